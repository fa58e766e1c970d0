task automatic test_range_stride();
  range_engine(EngStride);
endtask
