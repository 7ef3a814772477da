// CQ table, CQE reservation counts and MSI writes. Every change of a CQ's
// reservation count (a take or release from the context engine, or a
// firmware consumer-index write) runs alone through a three-stage pipeline
// that selects the CQ, does the arithmetic, and compares and commits, so no
// two updates overlap. A completed CQE on an armed CQ disarms it and leaves a
// pending MSI, and one MSI write is sent at a time, lowest CQ first, with at
// most four awaiting their write response.
module tsh_regs_cq
  import tsh_pkg::*;
  import tsh_regs_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Firmware access
  input logic i_req_valid,
  input reg_req_t i_req,
  output logic o_rsp_valid,
  output reg_rsp_t o_rsp,

  // Reservations from the context engine
  input logic i_rsv_hold,
  input logic i_rsv_valid,
  output logic o_rsv_ready,
  input rsv_req_t i_rsv,
  output logic o_rsv_done,
  output logic o_rsv_ok,

  // CQ state
  output cq_cfg_t [NUM_CQ-1:0] o_cq_cfg,
  input logic [NUM_CQ-1:0][CQ_IDX_W-1:0] i_cq_pi,

  // Completed CQEs and MSI writes
  input logic i_cqe_done_valid,
  input cqe_done_t i_cqe_done,
  output logic o_msi_aw_valid,
  input logic i_msi_aw_ready,
  output mem_a_t o_msi_aw,
  output logic o_msi_w_valid,
  input logic i_msi_w_ready,
  output mem_w_t o_msi_w,
  input logic i_msi_b_valid,
  input logic [1:0] i_msi_b_resp,
  output logic o_msi_sent,
  output logic [STICKY_W-1:0] o_sticky_set,
  output logic o_idle
);

  localparam int BASE_W = 42;
  localparam int MSI_ADDR_W = ADDR_W - 2;
  localparam int LANE_W = 4;
  localparam int LANES = DATA_W / 32;
  localparam int MSI_OUT_MAX = 4;
  localparam int MSI_OUT_W = $clog2(MSI_OUT_MAX + 1);

  // Table
  logic [NUM_CQ-1:0][BASE_W-1:0] base_r;
  logic [NUM_CQ-1:0][3:0] log_size_r;
  logic [NUM_CQ-1:0] valid_r;
  logic [NUM_CQ-1:0][CQ_IDX_W-1:0] ci_r;
  logic [NUM_CQ-1:0] armed_r;
  logic [NUM_CQ-1:0] armed_nxt;
  logic [NUM_CQ-1:0][MSI_ADDR_W-1:0] msi_addr_r;
  logic [NUM_CQ-1:0][CQ_IDX_W-1:0] reserved_r;

  // Firmware access decode
  logic [CQ_W-1:0] fw_cq;
  logic [2:0] fw_word;
  logic fw_write;
  logic fw_ci_write;
  logic rsp_valid_r;
  reg_rsp_t rsp_r;
  reg_rsp_t table_rsp;

  // Reservation pipeline
  logic ci_pending_r;
  logic [CQ_W-1:0] ci_cq_r;
  logic [CQ_IDX_W-1:0] ci_value_r;
  logic start_engine;
  logic start_firmware;
  logic op_valid_r;
  logic op_firmware_r;
  rsv_req_t op_r;
  logic calc_valid_r;
  logic calc_firmware_r;
  rsv_req_t calc_op_r;
  logic [CQ_CNT_W-1:0] calc_sum_r;
  logic [CQ_CNT_W-1:0] calc_limit_r;
  logic calc_cq_valid_r;
  logic [CQ_IDX_W-1:0] calc_reserved_r;
  logic [CQ_IDX_W-1:0] calc_advance_r;
  logic [CQ_IDX_W-1:0] calc_room_r;
  logic [CQ_IDX_W-1:0] sel_reserved;
  logic [CQ_IDX_W-1:0] sel_ci;
  logic [CQ_IDX_W-1:0] sel_pi;
  logic commit_ok;
  logic [CQ_IDX_W-1:0] commit_reserved;
  logic [CQ_CNT_W-1:0] consume_left;
  logic done_r;
  logic done_firmware_r;
  logic done_ok_r;

  // MSI
  logic [NUM_CQ-1:0] pending_r;
  logic [NUM_CQ-1:0] pending_nxt;
  logic [NUM_CQ-1:0] pending_pick;
  logic [CQ_W-1:0] pick_cq;
  logic msi_busy_r;
  logic msi_aw_valid_r;
  logic msi_w_valid_r;
  logic [CQ_W-1:0] msi_cq_r;
  logic [ADDR_W-1:0] msi_addr_out_r;
  logic msi_aw_fire;
  logic msi_w_fire;
  logic msi_aw_left;
  logic msi_w_left;
  logic msi_start;
  logic [MSI_OUT_W-1:0] msi_out_r;
  logic msi_sent_r;
  logic [STICKY_W-1:0] sticky_set_r;
  logic cqe_arm_hit;

  assign fw_cq = i_req.addr[8:5];
  assign fw_word = i_req.addr[4:2];
  assign fw_write = i_req_valid && i_req.write;
  assign fw_ci_write = fw_write && (fw_word == CQW_CI);

  // Table reads and write responses
  always_comb begin
    table_rsp = '0;
    if (!i_req.write) begin
      case (fw_word)
        CQW_BASE_LO: table_rsp.rdata = {base_r[fw_cq][25:0], 6'b0};
        CQW_BASE_HI: table_rsp.rdata = 32'(base_r[fw_cq][BASE_W-1:26]);
        CQW_LOG_SIZE: table_rsp.rdata = {valid_r[fw_cq], 27'b0, log_size_r[fw_cq]};
        CQW_CI: table_rsp.rdata = 32'(ci_r[fw_cq]);
        CQW_PI: table_rsp.rdata = 32'(i_cq_pi[fw_cq]);
        CQW_ARM: table_rsp.rdata = 32'(armed_r[fw_cq]);
        CQW_MSI_LO: table_rsp.rdata = {msi_addr_r[fw_cq][29:0], 2'b0};
        default: table_rsp.rdata = 32'(msi_addr_r[fw_cq][MSI_ADDR_W-1:30]);
      endcase
    end
  end

  // Table writes other than CI
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_r <= '0;
      log_size_r <= '0;
      valid_r <= '0;
      msi_addr_r <= '0;
    end else if (fw_write) begin
      case (fw_word)
        CQW_BASE_LO: base_r[fw_cq][25:0] <= i_req.wdata[31:6];
        CQW_BASE_HI: base_r[fw_cq][BASE_W-1:26] <= i_req.wdata[15:0];
        CQW_LOG_SIZE: begin
          log_size_r[fw_cq] <= i_req.wdata[3:0];
          valid_r[fw_cq] <= i_req.wdata[31];
        end
        CQW_MSI_LO: msi_addr_r[fw_cq][29:0] <= i_req.wdata[31:2];
        CQW_MSI_HI: msi_addr_r[fw_cq][MSI_ADDR_W-1:30] <= i_req.wdata[15:0];
        default: ;
      endcase
    end
  end

  // Firmware responses: at once, except a CI write, which answers when it commits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
    end else begin
      rsp_valid_r <= (i_req_valid && !fw_ci_write) || (done_r && done_firmware_r);
    end
    if (i_req_valid) begin
      rsp_r <= table_rsp;
    end
  end

  assign o_rsp_valid = rsp_valid_r;
  assign o_rsp = rsp_valid_r ? rsp_r : '0;

  // Reservation pipeline: the context engine goes first, and a firmware CI
  // write waits while the engine holds a context lock, so the engine's
  // reservation always finds the pipeline free within its lock budget.
  assign o_rsv_ready = !op_valid_r;
  assign start_engine = i_rsv_valid && !op_valid_r;
  assign start_firmware = ci_pending_r && !op_valid_r && !i_rsv_valid && !i_rsv_hold;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ci_pending_r <= 1'b0;
      op_valid_r <= 1'b0;
      calc_valid_r <= 1'b0;
      done_r <= 1'b0;
    end else begin
      if (fw_ci_write) begin
        ci_pending_r <= 1'b1;
      end else if (start_firmware) begin
        ci_pending_r <= 1'b0;
      end
      op_valid_r <= start_engine || start_firmware;
      calc_valid_r <= op_valid_r;
      done_r <= calc_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fw_ci_write) begin
      ci_cq_r <= fw_cq;
      ci_value_r <= i_req.wdata[CQ_IDX_W-1:0];
    end
    if (start_engine) begin
      op_r <= i_rsv;
      op_firmware_r <= 1'b0;
    end else if (start_firmware) begin
      op_r.op <= RSV_CONSUME;
      op_r.cq <= ci_cq_r;
      op_r.count <= ci_value_r;
      op_firmware_r <= 1'b1;
    end
  end

  // Stage 1: select the CQ and add or subtract
  assign sel_reserved = reserved_r[op_r.cq];
  assign sel_ci = ci_r[op_r.cq];
  assign sel_pi = i_cq_pi[op_r.cq];

  always_ff @(posedge i_clk) begin
    if (op_valid_r) begin
      calc_op_r <= op_r;
      calc_firmware_r <= op_firmware_r;
      calc_reserved_r <= sel_reserved;
      calc_limit_r <= CQ_CNT_W'(1) << log_size_r[op_r.cq];
      calc_cq_valid_r <= valid_r[op_r.cq];
      calc_advance_r <= op_r.count - sel_ci;
      calc_room_r <= sel_pi - sel_ci;
      if (op_r.op == RSV_TAKE) begin
        calc_sum_r <= CQ_CNT_W'(sel_reserved) + CQ_CNT_W'(op_r.count);
      end else begin
        calc_sum_r <= CQ_CNT_W'(sel_reserved) - CQ_CNT_W'(op_r.count);
      end
    end
  end

  // Stage 2: compare and commit
  assign consume_left = CQ_CNT_W'(calc_reserved_r) - CQ_CNT_W'(calc_advance_r);

  always_comb begin
    commit_ok = 1'b1;
    commit_reserved = calc_reserved_r;
    case (calc_op_r.op)
      RSV_TAKE: begin
        commit_ok = calc_cq_valid_r && (calc_sum_r <= calc_limit_r);
        commit_reserved = calc_sum_r[CQ_IDX_W-1:0];
      end
      RSV_RELEASE: begin
        commit_reserved = calc_sum_r[CQ_IDX_W] ? '0 : calc_sum_r[CQ_IDX_W-1:0];
      end
      default: begin
        commit_ok = (calc_advance_r <= calc_room_r);
        commit_reserved = consume_left[CQ_IDX_W] ? '0 : consume_left[CQ_IDX_W-1:0];
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_r <= '0;
      ci_r <= '0;
    end else if (calc_valid_r && commit_ok) begin
      reserved_r[calc_op_r.cq] <= commit_reserved;
      if (calc_op_r.op == RSV_CONSUME) begin
        ci_r[calc_op_r.cq] <= calc_op_r.count;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (calc_valid_r) begin
      done_firmware_r <= calc_firmware_r;
      done_ok_r <= commit_ok;
    end
  end

  assign o_rsv_done = done_r && !done_firmware_r;
  assign o_rsv_ok = done_ok_r;

  // Arm bits and pending MSIs. A CQE completion sees the arm bit as it was,
  // and a firmware write to ARM in the same cycle then takes effect.
  assign cqe_arm_hit = i_cqe_done_valid && !i_cqe_done.error && armed_r[i_cqe_done.cq];

  always_comb begin
    armed_nxt = armed_r;
    pending_nxt = pending_r;
    if (cqe_arm_hit) begin
      armed_nxt[i_cqe_done.cq] = 1'b0;
      pending_nxt[i_cqe_done.cq] = 1'b1;
    end
    if (fw_write && (fw_word == CQW_ARM)) begin
      armed_nxt[fw_cq] = i_req.wdata[0];
    end
    if (msi_start) begin
      pending_nxt = pending_nxt & ~pending_pick;
    end
  end

  // Lowest pending CQ
  assign pending_pick = pending_r & (~pending_r + 1'b1);

  always_comb begin
    pick_cq = '0;
    for (int c = 0; c < NUM_CQ; c++) begin
      if (pending_pick[c]) begin
        pick_cq = CQ_W'(c);
      end
    end
  end

  // MSI write: AW and W are offered together and may complete in any order
  assign msi_aw_fire = msi_aw_valid_r && i_msi_aw_ready;
  assign msi_w_fire = msi_w_valid_r && i_msi_w_ready;
  assign msi_aw_left = msi_aw_valid_r && !msi_aw_fire;
  assign msi_w_left = msi_w_valid_r && !msi_w_fire;
  assign msi_start = !msi_busy_r && (pending_r != '0) && (msi_out_r < MSI_OUT_W'(MSI_OUT_MAX));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= '0;
      pending_r <= '0;
      msi_busy_r <= 1'b0;
      msi_aw_valid_r <= 1'b0;
      msi_w_valid_r <= 1'b0;
      msi_sent_r <= 1'b0;
      msi_out_r <= '0;
      sticky_set_r <= '0;
    end else begin
      armed_r <= armed_nxt;
      pending_r <= pending_nxt;
      msi_sent_r <= 1'b0;
      if (msi_start) begin
        msi_busy_r <= 1'b1;
        msi_aw_valid_r <= 1'b1;
        msi_w_valid_r <= 1'b1;
      end else if (msi_busy_r) begin
        msi_aw_valid_r <= msi_aw_left;
        msi_w_valid_r <= msi_w_left;
        if (!msi_aw_left && !msi_w_left) begin
          msi_busy_r <= 1'b0;
          msi_sent_r <= 1'b1;
        end
      end
      msi_out_r <= msi_out_r + MSI_OUT_W'(msi_start) - MSI_OUT_W'(i_msi_b_valid);
      sticky_set_r[STICKY_CQE] <= i_cqe_done_valid && i_cqe_done.error;
      sticky_set_r[STICKY_MSI] <= i_msi_b_valid && (i_msi_b_resp != AXI_OKAY);
    end
  end

  always_ff @(posedge i_clk) begin
    if (msi_start) begin
      msi_cq_r <= pick_cq;
      msi_addr_out_r <= {msi_addr_r[pick_cq], 2'b00};
    end
  end

  // The CQ number sits in the 32-bit lane that the MSI address points at
  always_comb begin
    o_msi_w = '0;
    o_msi_w.last = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (msi_addr_out_r[2+:LANE_W] == LANE_W'(lane)) begin
        o_msi_w.data[lane*32+:32] = 32'(msi_cq_r);
        o_msi_w.strb[lane*4+:4] = 4'hF;
      end
    end
  end

  // Beat-aligned address; the strobes pick the MSI word inside the beat
  assign o_msi_aw.addr = {msi_addr_out_r[ADDR_W-1:6], 6'b0};
  assign o_msi_aw.len = 8'd0;
  assign o_msi_aw_valid = msi_aw_valid_r;
  assign o_msi_w_valid = msi_w_valid_r;
  assign o_msi_sent = msi_sent_r;
  assign o_sticky_set = sticky_set_r;

  // CQ configuration
  for (genvar c = 0; c < NUM_CQ; c++) begin : g_cq_cfg
    assign o_cq_cfg[c].base = base_r[c];
    assign o_cq_cfg[c].log_size = log_size_r[c];
    assign o_cq_cfg[c].valid = valid_r[c];
  end

  // No MSI pending, being sent or awaiting its response
  assign o_idle = (pending_r == '0) && !msi_busy_r && (msi_out_r == '0);

  // Assertions
  a_no_overlap : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    op_valid_r |=> !op_valid_r);

  a_take_within_size : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (calc_valid_r && (calc_op_r.op == RSV_TAKE) && commit_ok)
      |-> (CQ_CNT_W'(commit_reserved) <= calc_limit_r));

  a_msi_aw_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (msi_aw_valid_r && !i_msi_aw_ready) |=> (msi_aw_valid_r && $stable(o_msi_aw)));

  a_msi_w_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (msi_w_valid_r && !i_msi_w_ready) |=> (msi_w_valid_r && $stable(o_msi_w)));

  a_msi_one_lane : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    msi_w_valid_r |-> ($countones(o_msi_w.strb) == 4));

  a_msi_out_bounded : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    msi_out_r <= MSI_OUT_W'(MSI_OUT_MAX));

  a_msi_b_expected : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_msi_b_valid |-> (msi_out_r != '0));

  a_engine_waits_for_ready : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rsv_valid && !o_rsv_ready) |=> i_rsv_valid);

endmodule
