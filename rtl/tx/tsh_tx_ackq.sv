// ACK and NAK queues, two entries per priority. Each frame's CRC over its
// transport header and bitmap is computed on the way in, so the output can
// send it like a data frame whose payload is the bitmap.
module tsh_tx_ackq
  import tsh_pkg::*;
  import tsh_tx_pkg::*;
(
  input  logic                i_clk,
  input  logic                i_rst_n,
  input  logic [NUM_PRIO-1:0] i_paused,
  input  logic                i_ack_valid,
  output logic                o_ack_ready,
  input  ack_frame_t          i_ack,
  output logic                o_head_valid,
  output ack_entry_t          o_head,
  input  logic                i_pop,
  input  logic [2:0]          i_pop_prio,
  output logic                o_empty
);

  localparam int DEPTH = ACK_QUEUE_DEPTH;

  // Bitmaps apart from the other fields, to keep each array within 4,096 bits
  typedef struct packed {
    logic [QP_W-1:0] qp;
    opcode_e opcode;
    syndrome_e syndrome;
    logic [PSN_W-1:0] ack_psn;
    logic [PSN_W-1:0] epsn;
    logic [15:0] credit_limit;
    logic ecn_echo;
    logic ipv6;
    logic [2:0] prio;
    logic [PATH_W-1:0] path_idx;
    logic [ROUTE_W-1:0] route;
    logic [15:0] sport;
    logic [15:0] dest_qp;
  } ack_info_t;

  logic [BITMAP_W-1:0]   bitmap_r [NUM_PRIO][DEPTH];
  ack_info_t             info_r [NUM_PRIO][DEPTH];
  ack_info_t             in_info;
  ack_info_t             head_info;
  logic [31:0]           crc_r [NUM_PRIO][DEPTH];
  logic [DEPTH-1:0]      crc_ok_r [NUM_PRIO];
  logic [NUM_PRIO-1:0]   head_r;
  logic [1:0]            count_r [NUM_PRIO];

  logic                  accept;
  logic                  busy_r;
  logic [2:0]            busy_prio_r;
  logic                  busy_idx_r;
  logic                  in_idx;

  logic                  c_valid_r;
  logic [DATA_W-1:0]     c_data_r;
  logic                  crc_valid;
  logic [31:0]           crc_value;

  logic [NUM_PRIO-1:0]   ready_prio;
  logic [NUM_PRIO-1:0]   paused_r;
  logic [2:0]            head_prio;

  // Intake
  always_comb begin
    in_info.qp           = i_ack.qp;
    in_info.opcode       = i_ack.opcode;
    in_info.syndrome     = i_ack.syndrome;
    in_info.ack_psn      = i_ack.ack_psn;
    in_info.epsn         = i_ack.epsn;
    in_info.credit_limit = i_ack.credit_limit;
    in_info.ecn_echo     = i_ack.ecn_echo;
    in_info.ipv6         = i_ack.ipv6;
    in_info.prio         = i_ack.prio;
    in_info.path_idx     = i_ack.path_idx;
    in_info.route        = i_ack.route;
    in_info.sport        = i_ack.sport;
    in_info.dest_qp      = i_ack.dest_qp;
  end

  assign in_idx      = head_r[i_ack.prio] ^ count_r[i_ack.prio][0];
  assign o_ack_ready = !busy_r && (count_r[i_ack.prio] < 2'(DEPTH));
  assign accept      = i_ack_valid && o_ack_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r    <= 1'b0;
      c_valid_r <= 1'b0;
    end else begin
      c_valid_r <= accept;
      if (accept) begin
        busy_r <= 1'b1;
      end else if (crc_valid) begin
        busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      busy_prio_r <= i_ack.prio;
      busy_idx_r  <= in_idx;
      c_data_r    <= {i_ack.bitmap, ack_th(i_ack)};
      bitmap_r[i_ack.prio][in_idx] <= i_ack.bitmap;
      info_r[i_ack.prio][in_idx]   <= in_info;
    end
    if (crc_valid) begin
      crc_r[busy_prio_r][busy_idx_r] <= crc_value;
    end
  end

  tsh_crc32 u_crc (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(c_valid_r),
    .i_first(1'b1),
    .i_last (1'b1),
    .i_data (c_data_r),
    .i_keep ('1),
    .o_valid(crc_valid),
    .o_crc  (crc_value)
  );

  // Queue state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      for (int p = 0; p < NUM_PRIO; p++) begin
        count_r[p]  <= '0;
        crc_ok_r[p] <= '0;
      end
    end else begin
      for (int p = 0; p < NUM_PRIO; p++) begin
        if (accept && (i_ack.prio == 3'(p)) && !(i_pop && (i_pop_prio == 3'(p)))) begin
          count_r[p] <= count_r[p] + 2'd1;
        end else if (!(accept && (i_ack.prio == 3'(p))) && i_pop && (i_pop_prio == 3'(p))) begin
          count_r[p] <= count_r[p] - 2'd1;
        end
        if (i_pop && (i_pop_prio == 3'(p))) begin
          head_r[p] <= !head_r[p];
          crc_ok_r[p][head_r[p]] <= 1'b0;
        end
        if (accept && (i_ack.prio == 3'(p))) begin
          crc_ok_r[p][in_idx] <= 1'b0;
        end
        if (crc_valid && (busy_prio_r == 3'(p))) begin
          crc_ok_r[p][busy_idx_r] <= 1'b1;
        end
      end
    end
  end

  // Pause bits registered at the input
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      paused_r <= '0;
    end else begin
      paused_r <= i_paused;
    end
  end

  // Highest unpaused priority with a finished entry
  always_comb begin
    for (int p = 0; p < NUM_PRIO; p++) begin
      ready_prio[p] = (count_r[p] != '0) && crc_ok_r[p][head_r[p]] && !paused_r[p];
    end
    head_prio = '0;
    for (int p = 0; p < NUM_PRIO; p++) begin
      if (ready_prio[p]) begin
        head_prio = 3'(p);
      end
    end
  end

  assign o_head_valid = |ready_prio;
  assign head_info = info_r[head_prio][head_r[head_prio]];

  always_comb begin
    o_head.frame.qp           = head_info.qp;
    o_head.frame.opcode       = head_info.opcode;
    o_head.frame.syndrome     = head_info.syndrome;
    o_head.frame.ack_psn      = head_info.ack_psn;
    o_head.frame.epsn         = head_info.epsn;
    o_head.frame.credit_limit = head_info.credit_limit;
    o_head.frame.ecn_echo     = head_info.ecn_echo;
    o_head.frame.bitmap       = bitmap_r[head_prio][head_r[head_prio]];
    o_head.frame.ipv6         = head_info.ipv6;
    o_head.frame.prio         = head_info.prio;
    o_head.frame.path_idx     = head_info.path_idx;
    o_head.frame.route        = head_info.route;
    o_head.frame.sport        = head_info.sport;
    o_head.frame.dest_qp      = head_info.dest_qp;
  end
  assign o_head.crc   = crc_r[head_prio][head_r[head_prio]];

  always_comb begin
    o_empty = !busy_r;
    for (int p = 0; p < NUM_PRIO; p++) begin
      if (count_r[p] != '0) begin
        o_empty = 1'b0;
      end
    end
  end

  // Assertions
  for (genvar p = 0; p < NUM_PRIO; p++) begin : g_check
    a_queue_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r[p] <= 2'(DEPTH));

    a_pop_nonempty : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_pop && (i_pop_prio == 3'(p))) |-> (count_r[p] != '0) && crc_ok_r[p][head_r[p]]);
  end

  a_crc_for_pending : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    crc_valid |-> busy_r);

endmodule
