// Segmenter: takes jobs from the job queue and cuts each into MTU packets,
// giving every packet a frame slot. It runs at most two packets ahead of the
// filler, so a slot is taken shortly before the payload arrives. Every
// packet of a job starts at the same byte offset in a beat, and when that
// offset is not zero a packet shares its first beat with the one before.
module tsh_tx_seg
  import tsh_pkg::*;
  import tsh_tx_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic                  i_queue_valid,
  output logic                  o_queue_pop,
  input  job_entry_t            i_entry,
  input  logic                  i_slot_avail,
  input  logic                  i_fill_room,
  input  logic [SLOT_IDX_W-1:0] i_slot,
  output logic                  o_pkt_valid,
  output logic [SLOT_IDX_W-1:0] o_pkt_slot,
  output pkt_desc_t             o_pkt,
  output logic                  o_slot_wait,
  output logic                  o_busy,
  output logic [QP_W-1:0]       o_qp
);

  typedef enum logic [2:0] {
    S_IDLE,
    S_CALC1,
    S_CALC2,
    S_ISSUE,
    S_ADV1,
    S_ADV2
  } seg_state_e;

  seg_state_e state_r;
  seg_state_e state_nxt;

  // Job
  job_entry_t           job_r;
  logic [JOB_TAG_W-1:0] job_tag_r;
  logic [PSN_W-1:0]     psn_r;
  logic [PSN_W-1:0]     psn_nxt;
  logic [63:0]          remote_r;
  logic [63:0]          remote_nxt;
  logic [JOB_LEN_W-1:0] remain_r;
  logic [JOB_LEN_W-1:0] remain_nxt;
  logic                 first_r;
  logic                 first_nxt;
  logic                 job_start_r;
  logic                 job_start_nxt;
  logic                 remote_carry_r;
  logic                 remote_carry_nxt;
  logic [13:0]          mtu_len;

  // Packet being cut
  logic [PAY_LEN_W-1:0] payload_r;
  logic [PAY_LEN_W-1:0] payload_nxt;
  logic                 job_last_r;
  logic                 job_last_nxt;
  opcode_e              opcode_r;
  opcode_e              opcode_nxt;
  logic                 wr_last;

  logic                 load;
  logic                 issue;

  assign mtu_len     = 14'(mtu_bytes(job_r.mtu));
  assign load        = (state_r == S_IDLE) && i_queue_valid;
  assign o_queue_pop = load;
  assign issue       = (state_r == S_ISSUE) && i_slot_avail && i_fill_room;
  assign wr_last     = job_last_r && job_r.ends_wr;

  // Packet descriptor
  always_comb begin
    o_pkt          = '0;
    o_pkt.qp       = job_r.qp;
    o_pkt.sq_idx   = job_r.sq_idx;
    o_pkt.retx     = job_r.retx;
    o_pkt.job_tag  = job_tag_r;
    o_pkt.prio     = job_r.prio;
    o_pkt.ipv6     = job_r.ipv6;
    o_pkt.route    = job_r.route;
    o_pkt.sport    = job_r.sport;
    o_pkt.path_idx = job_r.path_idx;
    o_pkt.opcode   = opcode_r;
    o_pkt.dest_qp  = job_r.dest_qp;
    o_pkt.psn      = psn_r;
    o_pkt.len      = payload_r;
    o_pkt.offset   = job_r.offset;
    o_pkt.shared   = !job_start_r && (job_r.offset != '0);
    if (!job_r.probe) begin
      o_pkt.remote_addr = remote_r;
      o_pkt.rkey        = job_r.rkey;
      o_pkt.msg_length  = job_r.msg_length;
      if (wr_last && job_r.write_imm) begin
        o_pkt.imm = job_r.imm;
      end
    end
  end

  assign o_pkt_valid = issue;
  assign o_pkt_slot  = i_slot;

  // Cutting sequence
  always_comb begin
    state_nxt        = state_r;
    psn_nxt          = psn_r;
    remote_nxt       = remote_r;
    remain_nxt       = remain_r;
    first_nxt        = first_r;
    job_start_nxt    = job_start_r;
    remote_carry_nxt = remote_carry_r;
    payload_nxt      = payload_r;
    job_last_nxt     = job_last_r;
    opcode_nxt       = opcode_r;

    case (state_r)
      S_IDLE: begin
        if (load) begin
          psn_nxt       = i_entry.psn;
          remote_nxt    = i_entry.remote_addr;
          remain_nxt    = i_entry.bytes;
          first_nxt     = i_entry.wr_first;
          job_start_nxt = 1'b1;
          state_nxt     = S_CALC1;
        end
      end

      // Payload of this packet and whether it ends the job
      S_CALC1: begin
        job_last_nxt = (remain_r <= JOB_LEN_W'(mtu_len));
        payload_nxt  = job_last_nxt ? PAY_LEN_W'(remain_r) : PAY_LEN_W'(mtu_len);
        state_nxt    = S_CALC2;
      end

      S_CALC2: begin
        if (job_r.probe) begin
          opcode_nxt = OP_PROBE;
        end else if (first_r && wr_last) begin
          opcode_nxt = job_r.write_imm ? OP_WRITE_ONLY_IMM : OP_WRITE_ONLY;
        end else if (first_r) begin
          opcode_nxt = OP_WRITE_FIRST;
        end else if (wr_last) begin
          opcode_nxt = job_r.write_imm ? OP_WRITE_LAST_IMM : OP_WRITE_LAST;
        end else begin
          opcode_nxt = OP_WRITE_MIDDLE;
        end
        state_nxt = S_ISSUE;
      end

      S_ISSUE: begin
        if (issue) begin
          state_nxt = S_ADV1;
        end
      end

      // Next packet, low halves
      S_ADV1: begin
        psn_nxt       = psn_r + PSN_W'(1);
        remain_nxt    = remain_r - JOB_LEN_W'(payload_r);
        {remote_carry_nxt, remote_nxt[31:0]} = {1'b0, remote_r[31:0]} + 33'(mtu_len);
        first_nxt     = 1'b0;
        job_start_nxt = 1'b0;
        state_nxt     = job_last_r ? S_IDLE : S_ADV2;
      end

      // Next packet, high half
      S_ADV2: begin
        remote_nxt[63:32] = remote_r[63:32] + 32'(remote_carry_r);
        state_nxt         = S_CALC1;
      end

      default: state_nxt = S_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= S_IDLE;
      job_tag_r <= '0;
    end else begin
      state_r <= state_nxt;
      if (load) begin
        job_tag_r <= job_tag_r + JOB_TAG_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      job_r <= i_entry;
    end
    psn_r          <= psn_nxt;
    remote_r       <= remote_nxt;
    remain_r       <= remain_nxt;
    first_r        <= first_nxt;
    job_start_r    <= job_start_nxt;
    remote_carry_r <= remote_carry_nxt;
    payload_r      <= payload_nxt;
    job_last_r     <= job_last_nxt;
    opcode_r       <= opcode_nxt;
  end

  assign o_slot_wait = (state_r == S_ISSUE) && !i_slot_avail;
  assign o_busy      = (state_r != S_IDLE);
  assign o_qp        = job_r.qp;

  // Assertions
  a_payload_within_mtu : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pkt_valid |-> (o_pkt.len <= PAY_LEN_W'(MAX_MTU_BYTES)));

  a_pop_when_idle : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_queue_pop |-> i_queue_valid && (state_r == S_IDLE));

  a_probe_one_packet : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_pkt_valid && job_r.probe) |-> (o_pkt.len == '0) && job_last_r);

endmodule
