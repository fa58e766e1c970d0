task automatic test_range_spatial();
  range_engine(EngSpatial);
endtask
