task automatic test_range_stream();
  range_engine(EngStream);
endtask
