// MAC on an engine's transmit port. It takes beats at the clock rate but starts a frame only
// when the 200 Gb/s wire is free, checks the stream rules and the pause reaction, captures
// every frame and hands it to the fabric.
`timescale 1ps / 1ps
module tb_mac_tx
  import tb_pkg::*;
#(
  parameter int ENGINE = 0
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_tvalid,
  output logic o_tready,
  input logic [DATA_W-1:0] i_tdata,
  input logic [KEEP_W-1:0] i_tkeep,
  input logic i_tlast,
  output logic [NUM_PRIO-1:0] o_xoff
);
  // A frame may still start this many cycles after its pause is sampled
  localparam int XOFF_REACTION_CYCLES = 4;

  tb_mac_ctrl ctrl;
  tb_frame current;
  bit started;
  realtime wire_free;
  longint cycle;
  longint xoff_since[NUM_PRIO];
  bit [NUM_PRIO-1:0] xoff_prev;
  bit stalled;
  bit [DATA_W+KEEP_W:0] held;

  function automatic void error(string message);
    tb_hooks::error($sformatf("MAC transmit %s: %s", tb_env::engine_name(ENGINE), message));
  endfunction

  function automatic bit keep_ok(bit [KEEP_W-1:0] keep, bit last);
    if (!last) begin
      return &keep;
    end
    return keep[0] && ((keep & (keep + 1'b1)) == 0);
  endfunction

  initial begin
    o_tready = 0;
    o_xoff = 0;
    tb_env::init();
    ctrl = tb_env::mac[ENGINE];
  end

  always @(posedge i_clk) begin
    automatic realtime now = $realtime;
    bit ready;
    cycle++;

    if (!i_rst_n) begin
      current = null;
      started = 0;
      stalled = 0;
      o_tready <= 1'b0;
    end else begin
      // Frame start: tvalid first seen at this edge was driven after the previous one, so the
      // decision is judged against the pause levels sampled up to the previous edge.
      if (i_tvalid && !started) begin
        automatic int prio = int'(i_tdata[14*8+5+:3]);
        started = 1;
        ctrl.frames_started[prio]++;
        ctrl.xoff_checked_starts++;
        if (xoff_prev[prio] && (cycle - 1) - xoff_since[prio] > XOFF_REACTION_CYCLES) begin
          ctrl.xoff_violations++;
          error($sformatf("frame of paused priority %0d started %0d cycles after XOFF was sampled",
                          prio, (cycle - 1) - xoff_since[prio]));
        end
      end

      if (stalled && (!i_tvalid || held != {i_tdata, i_tkeep, i_tlast})) begin
        error("beat changed or dropped before TREADY");
      end
      if (current != null && !i_tvalid) begin
        error("TVALID dropped inside a frame");
      end

      if (i_tvalid && o_tready) begin
        if (current == null) begin
          current = new();
          current.engine = ENGINE;
          current.dir = TB_DIR_TX;
          current.t_start = now;
        end
        if (!keep_ok(i_tkeep, i_tlast)) begin
          error($sformatf("TKEEP 0x%016h on a %s beat", i_tkeep, i_tlast ? "last" : "middle"));
        end
        for (int lane = 0; lane < KEEP_W; lane++) begin
          if (i_tkeep[lane]) begin
            current.data.push_back(i_tdata[lane*8+:8]);
          end
        end
        if (i_tlast) begin
          current.t_end = now;
          if (wire_free < current.t_start) begin
            wire_free = current.t_start;
          end
          wire_free += realtime'((current.len() + WIRE_OVERHEAD_BYTES) * WIRE_PS_PER_BYTE);
          tb_env::capture(current);
          tb_env::fabric.push(ENGINE, current, now);
          current = null;
          started = 0;
        end
      end
      stalled = i_tvalid && !o_tready;
      held = {i_tdata, i_tkeep, i_tlast};

      // A new frame waits for the wire; inside a frame only the random stall applies
      ready = ctrl.rng.chance_pct(ctrl.tx_ready_pct);
      if (current == null && ctrl.pace && now + CLOCK_PERIOD_PS < wire_free) begin
        ready = 0;
      end
      o_tready <= ready;
    end

    for (int prio = 0; prio < NUM_PRIO; prio++) begin
      if (o_xoff[prio] && !xoff_prev[prio]) begin
        xoff_since[prio] = cycle;
      end
    end
    xoff_prev = o_xoff;
    o_xoff <= ctrl.xoff;
  end
endmodule
