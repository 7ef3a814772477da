// Knobs and results of the MAC models of one engine
class tb_mac_ctrl;
  int engine;
  int tx_ready_pct = 100;
  bit [NUM_PRIO-1:0] xoff;
  bit rx_enable = 1;
  bit pace = 1;
  int xoff_violations;
  int xoff_checked_starts;
  int frames_started[NUM_PRIO];
  int frames_dropped_in_reset;
  tb_rng rng;

  function new(int engine_index, bit [63:0] seed);
    engine = engine_index;
    rng = new(seed);
  endfunction

  function void pause(int prio);
    xoff[prio] = 1'b1;
  endfunction

  function void resume(int prio);
    xoff[prio] = 1'b0;
  endfunction
endclass
