task automatic test_range_corr();
  range_engine(EngCorr);
endtask
