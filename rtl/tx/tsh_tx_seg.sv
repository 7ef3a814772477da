// Segmenter: cuts each job into MTU packets, gives each packet a frame slot
// and issues its payload reads, one or two per packet because reads are split
// at 4 KB boundaries. A packet is issued only when a slot is free, its payload
// fits under the committed-byte cap and its reads fit in the read tags, so the
// segmenter runs ahead of the output by up to 40 KB.
module tsh_tx_seg
  import tsh_pkg::*;
  import tsh_tx_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic                  i_job_valid,
  output logic                  o_job_ready,
  input  tx_job_t               i_job,
  input  logic                  i_slot_avail,
  input  logic [SLOT_IDX_W-1:0] i_slot,
  output logic                  o_pkt_valid,
  output logic [SLOT_IDX_W-1:0] o_pkt_slot,
  output pkt_desc_t             o_pkt,
  output logic                  o_ar_valid,
  input  logic                  i_ar_ready,
  output mem_a_t                o_ar,
  input  logic                  i_read_done,
  input  logic [COMMIT_W-1:0]   i_uncommit,
  input  logic                  i_kill_valid,
  input  logic [JOB_TAG_W-1:0]  i_kill_tag,
  input  logic                  i_kill_job,
  output logic                  o_slot_wait,
  output logic                  o_busy,
  output logic [TAG_CNT_W-1:0]  o_reads_out,
  output logic [COMMIT_W-1:0]   o_committed
);

  localparam logic [COMMIT_W-1:0] COMMIT_CAP = COMMIT_W'(COMMIT_CAP_BYTES);
  localparam logic [TAG_CNT_W-1:0] READ_TAGS = TAG_CNT_W'(PAYLOAD_READS);

  typedef enum logic [2:0] {
    S_IDLE,
    S_CALC1,
    S_CALC2,
    S_CALC3,
    S_ISSUE,
    S_READ2,
    S_ADV1,
    S_ADV2
  } seg_state_e;

  seg_state_e state_r;
  seg_state_e state_nxt;

  // Job
  tx_job_t              job_r;
  logic [JOB_TAG_W-1:0] job_tag_r;
  logic [JOB_TAG_W-1:0] job_tag_nxt;
  logic [PSN_W-1:0]     psn_r;
  logic [PSN_W-1:0]     psn_nxt;
  logic [ADDR_W-1:0]    local_r;
  logic [ADDR_W-1:0]    local_nxt;
  logic [63:0]          remote_r;
  logic [63:0]          remote_nxt;
  logic [LEN_W-1:0]     remain_r;
  logic [LEN_W-1:0]     remain_nxt;
  logic [7:0]           pkts_left_r;
  logic [7:0]           pkts_left_nxt;
  logic                 first_r;
  logic                 first_nxt;
  logic                 local_carry_r;
  logic                 local_carry_nxt;
  logic                 remote_carry_r;
  logic                 remote_carry_nxt;
  logic [13:0]          mtu_len;

  // Packet being cut
  logic [PAY_LEN_W-1:0] payload_r;
  logic [PAY_LEN_W-1:0] payload_nxt;
  logic                 wr_last_r;
  logic                 wr_last_nxt;
  opcode_e              opcode_r;
  opcode_e              opcode_nxt;
  logic [BEAT_IDX_W-1:0] beats_r;
  logic [BEAT_IDX_W-1:0] beats_nxt;
  logic [BEAT_IDX_W-1:0] beats_to_4k_r;
  logic [BEAT_IDX_W-1:0] beats_to_4k_nxt;
  logic [1:0]           nreads_r;
  logic [1:0]           nreads_nxt;
  logic [7:0]           read1_len_r;
  logic [7:0]           read1_len_nxt;
  logic [7:0]           read2_len_r;
  logic [7:0]           read2_len_nxt;
  logic [ADDR_W-1:0]    read2_addr_r;
  logic [ADDR_W-1:0]    read2_addr_nxt;

  // Read port and credits
  logic                 ar_valid_r;
  logic                 ar_valid_nxt;
  mem_a_t               ar_r;
  mem_a_t               ar_nxt;
  logic                 ar_free;
  logic [TAG_CNT_W-1:0] reads_r;
  logic [TAG_CNT_W-1:0] reads_nxt;
  logic [COMMIT_W-1:0]  room_r;
  logic [COMMIT_W-1:0]  room_nxt;

  logic                 killed;
  logic                 issue;
  logic                 job_fire;

  assign mtu_len     = 14'(mtu_bytes(job_r.mtu));
  assign ar_free     = !ar_valid_r || i_ar_ready;
  assign killed      = (i_kill_valid && (i_kill_tag == job_tag_r)) || i_kill_job;
  assign o_job_ready = (state_r == S_IDLE);
  assign job_fire    = i_job_valid && o_job_ready;

  assign issue = (state_r == S_ISSUE) && !killed && i_slot_avail && ar_free
                 && (COMMIT_W'(payload_r) <= room_r)
                 && (reads_r <= READ_TAGS - TAG_CNT_W'(nreads_r));

  // Packet descriptor
  always_comb begin
    o_pkt             = '0;
    o_pkt.qp          = job_r.qp;
    o_pkt.sq_idx      = job_r.sq_idx;
    o_pkt.retx        = job_r.retx;
    o_pkt.job_tag     = job_tag_r;
    o_pkt.prio        = job_r.prio;
    o_pkt.ipv6        = job_r.ipv6;
    o_pkt.route       = job_r.route;
    o_pkt.sport       = job_r.sport;
    o_pkt.path_idx    = job_r.path_idx;
    o_pkt.opcode      = opcode_r;
    o_pkt.dest_qp     = job_r.dest_qp;
    o_pkt.psn         = psn_r;
    o_pkt.len         = payload_r;
    o_pkt.offset      = local_r[5:0];
    if (!job_r.probe) begin
      o_pkt.remote_addr = remote_r;
      o_pkt.rkey        = job_r.rkey;
      o_pkt.msg_length  = job_r.msg_length;
      if (wr_last_r && (job_r.wr_opcode == WR_WRITE_IMM)) begin
        o_pkt.imm = job_r.imm;
      end
    end
  end

  assign o_pkt_valid = issue;
  assign o_pkt_slot  = i_slot;

  // Cutting sequence
  always_comb begin
    state_nxt        = state_r;
    job_tag_nxt      = job_tag_r;
    psn_nxt          = psn_r;
    local_nxt        = local_r;
    remote_nxt       = remote_r;
    remain_nxt       = remain_r;
    pkts_left_nxt    = pkts_left_r;
    first_nxt        = first_r;
    local_carry_nxt  = local_carry_r;
    remote_carry_nxt = remote_carry_r;
    payload_nxt      = payload_r;
    wr_last_nxt      = wr_last_r;
    opcode_nxt       = opcode_r;
    beats_nxt        = beats_r;
    beats_to_4k_nxt  = beats_to_4k_r;
    nreads_nxt       = nreads_r;
    read1_len_nxt    = read1_len_r;
    read2_len_nxt    = read2_len_r;
    read2_addr_nxt   = read2_addr_r;
    ar_valid_nxt     = ar_valid_r && !i_ar_ready;
    ar_nxt           = ar_r;

    case (state_r)
      S_IDLE: begin
        if (job_fire) begin
          job_tag_nxt   = job_tag_r + JOB_TAG_W'(1);
          psn_nxt       = i_job.psn;
          local_nxt     = i_job.local_addr;
          remote_nxt    = i_job.remote_addr;
          remain_nxt    = i_job.probe ? '0 : i_job.bytes_left;
          pkts_left_nxt = i_job.probe ? 8'd1 : i_job.npkts;
          first_nxt     = i_job.wr_first;
          state_nxt     = S_CALC1;
        end
      end

      // Payload of this packet and its position in the WR
      S_CALC1: begin
        wr_last_nxt = (remain_r <= LEN_W'(mtu_len));
        payload_nxt = wr_last_nxt ? remain_r[PAY_LEN_W-1:0] : PAY_LEN_W'(mtu_len);
        state_nxt   = killed ? S_IDLE : S_CALC2;
      end

      // Opcode and covering beats
      S_CALC2: begin
        if (job_r.probe) begin
          opcode_nxt = OP_PROBE;
        end else if (first_r && wr_last_r) begin
          opcode_nxt = (job_r.wr_opcode == WR_WRITE_IMM) ? OP_WRITE_ONLY_IMM : OP_WRITE_ONLY;
        end else if (first_r) begin
          opcode_nxt = OP_WRITE_FIRST;
        end else if (wr_last_r) begin
          opcode_nxt = (job_r.wr_opcode == WR_WRITE_IMM) ? OP_WRITE_LAST_IMM : OP_WRITE_LAST;
        end else begin
          opcode_nxt = OP_WRITE_MIDDLE;
        end
        beats_nxt       = BEAT_IDX_W'((14'(local_r[5:0]) + 14'(payload_r) + 14'd63) >> 6);
        beats_to_4k_nxt = 7'd64 - 7'(local_r[11:6]);
        read2_addr_nxt  = {local_r[ADDR_W-1:12] + (ADDR_W - 12)'(1), 12'h000};
        state_nxt       = killed ? S_IDLE : S_CALC3;
      end

      // Split at the 4 KB boundary
      S_CALC3: begin
        if (payload_r == '0) begin
          nreads_nxt = 2'd0;
        end else if (beats_r > beats_to_4k_r) begin
          nreads_nxt = 2'd2;
        end else begin
          nreads_nxt = 2'd1;
        end
        read1_len_nxt = 8'((beats_r > beats_to_4k_r) ? beats_to_4k_r : beats_r) - 8'd1;
        read2_len_nxt = 8'(beats_r - beats_to_4k_r) - 8'd1;
        state_nxt     = killed ? S_IDLE : S_ISSUE;
      end

      S_ISSUE: begin
        if (killed) begin
          state_nxt = S_IDLE;
        end else if (issue) begin
          if (nreads_r != 2'd0) begin
            ar_valid_nxt = 1'b1;
            ar_nxt.addr  = {local_r[ADDR_W-1:6], 6'h00};
            ar_nxt.len   = read1_len_r;
          end
          state_nxt = (nreads_r == 2'd2) ? S_READ2 : S_ADV1;
        end
      end

      // The second read is issued even if the job is killed, because the
      // filler already waits for its beats.
      S_READ2: begin
        if (ar_free) begin
          ar_valid_nxt = 1'b1;
          ar_nxt.addr  = read2_addr_r;
          ar_nxt.len   = read2_len_r;
          state_nxt    = S_ADV1;
        end
      end

      // Next packet, low halves
      S_ADV1: begin
        psn_nxt          = psn_r + PSN_W'(1);
        remain_nxt       = remain_r - LEN_W'(payload_r);
        {local_carry_nxt, local_nxt[31:0]}   = {1'b0, local_r[31:0]} + 33'(payload_r);
        {remote_carry_nxt, remote_nxt[31:0]} = {1'b0, remote_r[31:0]} + 33'(mtu_len);
        pkts_left_nxt    = pkts_left_r - 8'd1;
        first_nxt        = 1'b0;
        if (wr_last_r || (pkts_left_r <= 8'd1) || killed) begin
          state_nxt = S_IDLE;
        end else begin
          state_nxt = S_ADV2;
        end
      end

      // Next packet, high halves
      S_ADV2: begin
        local_nxt[ADDR_W-1:32] = local_r[ADDR_W-1:32] + (ADDR_W - 32)'(local_carry_r);
        remote_nxt[63:32]      = remote_r[63:32] + 32'(remote_carry_r);
        state_nxt              = killed ? S_IDLE : S_CALC1;
      end

      default: state_nxt = S_IDLE;
    endcase
  end

  // Credits
  always_comb begin
    reads_nxt = reads_r + (issue ? TAG_CNT_W'(nreads_r) : '0) - TAG_CNT_W'(i_read_done);
    room_nxt  = room_r - (issue ? COMMIT_W'(payload_r) : '0) + i_uncommit;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= S_IDLE;
      job_tag_r  <= '0;
      ar_valid_r <= 1'b0;
      reads_r    <= '0;
      room_r     <= COMMIT_CAP;
    end else begin
      state_r    <= state_nxt;
      job_tag_r  <= job_tag_nxt;
      ar_valid_r <= ar_valid_nxt;
      reads_r    <= reads_nxt;
      room_r     <= room_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_fire) begin
      job_r <= i_job;
    end
    psn_r          <= psn_nxt;
    local_r        <= local_nxt;
    remote_r       <= remote_nxt;
    remain_r       <= remain_nxt;
    pkts_left_r    <= pkts_left_nxt;
    first_r        <= first_nxt;
    local_carry_r  <= local_carry_nxt;
    remote_carry_r <= remote_carry_nxt;
    payload_r      <= payload_nxt;
    wr_last_r      <= wr_last_nxt;
    opcode_r       <= opcode_nxt;
    beats_r        <= beats_nxt;
    beats_to_4k_r  <= beats_to_4k_nxt;
    nreads_r       <= nreads_nxt;
    read1_len_r    <= read1_len_nxt;
    read2_len_r    <= read2_len_nxt;
    read2_addr_r   <= read2_addr_nxt;
    ar_r           <= ar_nxt;
  end

  assign o_ar_valid  = ar_valid_r;
  assign o_ar        = ar_r;
  assign o_slot_wait = (state_r == S_ISSUE) && !i_slot_avail;
  assign o_busy      = (state_r != S_IDLE) || ar_valid_r;
  assign o_reads_out = reads_r;
  assign o_committed = COMMIT_CAP - room_r;

  // Assertions
  a_read_tags : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    reads_r <= READ_TAGS);

  a_commit_cap : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    room_r <= COMMIT_CAP);

  a_ar_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ar_valid && !i_ar_ready) |=> (o_ar_valid && $stable(o_ar)));

  a_read_within_4k : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ar_valid |-> ((13'(o_ar.addr[11:6]) + 13'(o_ar.len)) < 13'd64));

  a_payload_within_mtu : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pkt_valid |-> (o_pkt.len <= PAY_LEN_W'(MAX_MTU_BYTES)));

endmodule
