// MAC on an engine's receive port: frames from the fabric, one beat a cycle, no faster than
// the 200 Gb/s wire, with the MAC error and congestion flags on the last beat.
`timescale 1ps / 1ps
module tb_mac_rx
  import tb_pkg::*;
#(
  parameter int ENGINE = 0
) (
  input logic i_clk,
  input logic i_rst_n,
  output logic o_tvalid,
  input logic i_tready,
  output logic [DATA_W-1:0] o_tdata,
  output logic [KEEP_W-1:0] o_tkeep,
  output logic o_tlast,
  output logic o_tuser,
  output logic o_ecn
);
  // Frames into this engine travel in the fabric direction of the other engine
  localparam int DIRECTION = 1 - ENGINE;

  tb_mac_ctrl ctrl;
  tb_frame pending[$];
  tb_frame current;
  int beat;
  realtime wire_free;
  int out_of_reset_cycles;

  function automatic void error(string message);
    tb_hooks::error($sformatf("MAC receive %s: %s", tb_env::engine_name(ENGINE), message));
  endfunction

  initial begin
    o_tvalid = 0;
    o_tdata = 0;
    o_tkeep = 0;
    o_tlast = 0;
    o_tuser = 0;
    o_ecn = 0;
    tb_env::init();
    ctrl = tb_env::mac[ENGINE];
  end

  always @(posedge i_clk) begin
    automatic realtime now = $realtime;
    tb_frame arrived;

    forever begin
      arrived = tb_env::fabric.pop(DIRECTION, now);
      if (arrived == null) begin
        break;
      end
      pending.push_back(arrived);
    end

    if (!i_rst_n) begin
      // Frames that reach an engine in reset are lost
      ctrl.frames_dropped_in_reset += pending.size();
      pending.delete();
      current = null;
      out_of_reset_cycles = 0;
      o_tvalid <= 1'b0;
      o_tlast <= 1'b0;
    end else begin
      out_of_reset_cycles++;
      if (out_of_reset_cycles > 1 && !i_tready) begin
        error("TREADY low out of reset");
      end

      if (o_tvalid && i_tready && current != null) begin
        beat++;
        if (beat * BEAT_BYTES >= current.len()) begin
          current = null;
        end
      end

      if (current == null && pending.size() > 0 && ctrl.rx_enable &&
          (!ctrl.pace || now >= wire_free)) begin
        current = pending.pop_front();
        current.t_start = now;
        current.t_end = now + realtime'(((current.len() + BEAT_BYTES - 1) / BEAT_BYTES) * CLOCK_PERIOD_PS);
        beat = 0;
        wire_free = now + realtime'((current.len() + WIRE_OVERHEAD_BYTES) * WIRE_PS_PER_BYTE);
        tb_env::capture(current);
      end

      if (current != null) begin
        automatic bit [DATA_W-1:0] data = '0;
        automatic bit [KEEP_W-1:0] keep = '0;
        automatic bit last = (beat + 1) * BEAT_BYTES >= current.len();
        for (int lane = 0; lane < BEAT_BYTES; lane++) begin
          automatic int index = beat * BEAT_BYTES + lane;
          if (index < current.len()) begin
            data[lane*8+:8] = current.data[index];
            keep[lane] = 1'b1;
          end
        end
        o_tvalid <= 1'b1;
        o_tdata <= data;
        o_tkeep <= keep;
        o_tlast <= last;
        o_tuser <= last && current.tuser;
        o_ecn <= last && current.ecn_pin;
      end else begin
        o_tvalid <= 1'b0;
        o_tlast <= 1'b0;
        o_tuser <= 1'b0;
        o_ecn <= 1'b0;
      end
    end
  end
endmodule
