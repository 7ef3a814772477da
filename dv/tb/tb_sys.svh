// Clock, cycle count and reset control for tests
class tb_sys;
  virtual tb_sys_if vif;

  function new(virtual tb_sys_if sys_vif);
    vif = sys_vif;
  endfunction

  task wait_cycles(int count);
    repeat (count) @(posedge vif.clk);
  endtask

  function longint cycle();
    return vif.cycle;
  endfunction

  function real now_ns();
    return $realtime / 1000.0;
  endfunction

  // Holds the chosen engines (and their memory models) in reset for the given number of edges,
  // then returns just after the first edge at which reset is sampled released, so an access
  // started at once falls in the first cycle after reset.
  task reset(bit [1:0] engines, bit with_memory, int cycles);
    @(negedge vif.clk);
    vif.rst_n = vif.rst_n & ~engines;
    if (with_memory) begin
      vif.mem_rst_n = vif.mem_rst_n & ~engines;
    end
    repeat (cycles) @(negedge vif.clk);
    vif.rst_n = vif.rst_n | engines;
    vif.mem_rst_n = vif.mem_rst_n | engines;
    for (int engine = 0; engine < 2; engine++) begin
      if (engines[engine]) begin
        foreach (tb_hooks::observers[i]) begin
          tb_hooks::observers[i].reset(engine);
        end
      end
    end
    @(posedge vif.clk);
  endtask
endclass
