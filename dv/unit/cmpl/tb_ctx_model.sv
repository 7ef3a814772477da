// Behavioral context cache for one client port: random response latency,
// locked reads, masked write-back, and checks of the client's side of the
// lock protocol.
module tb_ctx_model
  import tsh_pkg::*;
#(
  parameter ctx_mask_t ALLOWED_MASK = '0,
  parameter int SEED = 1
) (
  input  logic      i_clk,
  input  logic      i_rst_n,
  input  logic      i_req_valid,
  output logic      o_req_ready,
  input  ctx_req_t  i_req,
  output logic      o_rsp_valid,
  output ctx_t      o_rsp_data,
  input  logic      i_wr_valid,
  output logic      o_wr_ready,
  input  ctx_wr_t   i_wr,
  output int        o_errors
);

  localparam int LOCK_LIMIT = 8;

  ctx_t mem [NUM_QP];

  int unsigned     rng;
  logic            busy;
  int              wait_cycles;
  ctx_req_t        pending;
  logic            locked;
  logic [QP_W-1:0] locked_qp;
  int              lock_age;
  int              reads;
  int              writes;
  logic            wr_open;

  // Fixed hit timing for throughput runs: answer 3 cycles after the request is
  // taken and take every write-back at once. Random timing when clear.
  logic            fixed_timing = 1'b0;

  function automatic int unsigned next_random();
    rng = rng * 1103515245 + 12345;
    return rng >> 8;
  endfunction

  initial begin
    rng      = SEED;
    o_errors = 0;
    reads    = 0;
    writes   = 0;
    for (int q = 0; q < NUM_QP; q++) begin
      mem[q] = '0;
    end
  end

  assign o_req_ready = i_rst_n && !busy && !locked;
  assign o_wr_ready  = i_rst_n && locked && wr_open;

  always @(posedge i_clk) begin
    o_rsp_valid <= 1'b0;
    if (!i_rst_n) begin
      wr_open  <= 1'b0;
      busy     <= 1'b0;
      locked   <= 1'b0;
      lock_age <= 0;
    end else begin
      wr_open <= fixed_timing || ((next_random() & 3) != 0);

      if (i_req_valid && o_req_ready) begin
        busy        <= 1'b1;
        pending     <= i_req;
        wait_cycles <= fixed_timing ? 1 : 2 + int'(next_random() % 8);
      end

      if (busy) begin
        if (wait_cycles == 0) begin
          o_rsp_valid <= 1'b1;
          o_rsp_data  <= mem[pending.qp];
          busy        <= 1'b0;
          reads       <= reads + 1;
          if (pending.lock) begin
            locked    <= 1'b1;
            locked_qp <= pending.qp;
            lock_age  <= 0;
          end
        end else begin
          wait_cycles <= wait_cycles - 1;
        end
      end

      // The limit runs to the write-back being presented. The wait for
      // wr_open after that is this model's own backpressure.
      if (locked && !i_wr_valid) begin
        lock_age <= lock_age + 1;
        if (lock_age > LOCK_LIMIT) begin
          $error("ctx model: lock on QP %0d held for more than %0d cycles", locked_qp, LOCK_LIMIT);
          o_errors <= o_errors + 1;
        end
      end

      if (i_wr_valid && o_wr_ready) begin
        if (i_wr.qp != locked_qp) begin
          $error("ctx model: write to QP %0d while QP %0d is locked", i_wr.qp, locked_qp);
          o_errors <= o_errors + 1;
        end
        if ((i_wr.mask & ~ALLOWED_MASK) != '0) begin
          $error("ctx model: write mask %h outside the unit's group", i_wr.mask);
          o_errors <= o_errors + 1;
        end
        for (int b = 0; b < CTX_BYTES; b++) begin
          if (i_wr.mask[b]) begin
            mem[i_wr.qp][8*b+:8] = i_wr.data[8*b+:8];
          end
        end
        locked <= 1'b0;
        writes <= writes + 1;
      end

      if (i_wr_valid && !locked) begin
        $error("ctx model: write-back without a lock");
        o_errors <= o_errors + 1;
      end
    end
  end

endmodule
