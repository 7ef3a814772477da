// Fabric hook that drops chosen frames; extend it and add it to tb_fabric::filters
virtual class tb_frame_filter;
  pure virtual function bit drop(int direction, tb_frame item);
endclass
