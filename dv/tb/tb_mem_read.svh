// One read burst on a memory port
class tb_mem_read;
  int id;
  bit [47:0] addr;
  int beats;
  int beats_sent;
  realtime ar_time;
  realtime ready_time;
  realtime answer_time = -1;
  bit [1:0] resp;
  bit [1:0] beat_resp[$];
endclass
