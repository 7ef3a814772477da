// Frame slots and staging pages. A slot holds a packet's descriptor from the
// segmenter until its frame leaves, and we pick the oldest eligible frame for
// the output and the newest paused one when staging must be freed. Resends
// that a cumulative ACK covers and frames of a flushed QP are released here
// without a loss report.
module tsh_tx_slots
  import tsh_pkg::*;
  import tsh_tx_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic [NUM_PRIO-1:0]   i_paused,
  input  logic                  i_pkt_valid,
  input  logic [SLOT_IDX_W-1:0] i_pkt_slot,
  input  pkt_desc_t             i_pkt,
  input  logic                  i_slot_wait,
  output logic                  o_slot_avail,
  output logic [SLOT_IDX_W-1:0] o_slot_free,
  input  logic [SLOT_IDX_W-1:0] i_fill_slot,
  output pkt_desc_t             o_fill_desc,
  input  logic                  i_page_take,
  input  logic                  i_wait_page,
  output logic                  o_page_avail,
  output logic [PAGE_W-1:0]     o_page_next,
  input  logic                  i_done_valid,
  input  fill_done_t            i_done,
  input  logic                  i_done_drop,
  output logic [QP_W-1:0]       o_done_qp,
  output logic [JOB_TAG_W-1:0]  o_done_job_tag,
  output logic [SQ_IDX_W-1:0]   o_done_sq_idx,
  output logic                  o_done_retx,
  output logic [PSN_W-1:0]      o_done_psn,
  output logic                  o_done_covered,
  input  logic                  i_data_take,
  input  logic                  i_data_cancel,
  output logic                  o_data_avail,
  output logic [SLOT_IDX_W-1:0] o_data_slot,
  input  logic [SLOT_IDX_W-1:0] i_prep_slot,
  output pkt_desc_t             o_prep_desc,
  output page_list_t            o_prep_pages,
  output logic [31:0]           o_prep_crc,
  output logic                  o_prep_drop,
  input  logic                  i_sent_data,
  input  logic [SLOT_IDX_W-1:0] i_sent_slot,
  input  logic                  i_flush_valid,
  input  logic [QP_W-1:0]       i_flush_qp,
  output logic                  o_flush_hit,
  input  logic                  i_acked_valid,
  input  free_req_t             i_acked,
  input  logic                  i_loss_ready,
  output logic                  o_discard,
  output logic [QP_W-1:0]       o_discard_qp,
  output logic [PSN_W-1:0]      o_discard_psn,
  output logic                  o_release_covered,
  output logic [COMMIT_W-1:0]   o_uncommit,
  output logic                  o_used
);

  localparam int PAGE_CNT_W = 5;

  // Descriptors are kept in two halves so that neither array passes the
  // 4,096-bit limit for flop arrays.
  localparam int DESC_W = $bits(pkt_desc_t);
  localparam int DESC_LO_W = DESC_W / 2;
  localparam int DESC_HI_W = DESC_W - DESC_LO_W;

  logic [NUM_PRIO-1:0]     xoff_r;
  logic                    pkt_valid;
  logic [SLOT_IDX_W-1:0]   pkt_slot;
  pkt_desc_t               pkt;
  logic                    done_valid;
  fill_done_t              done;
  logic                    done_drop;
  logic                    data_take;
  logic                    data_cancel;
  logic [SLOT_IDX_W-1:0]   prep_slot;
  logic                    sent_data;
  logic [SLOT_IDX_W-1:0]   sent_slot;
  logic                    page_take;

  assign xoff_r      = i_paused;
  assign pkt_valid   = i_pkt_valid;
  assign pkt_slot    = i_pkt_slot;
  assign pkt         = i_pkt;
  assign done_valid  = i_done_valid;
  assign done        = i_done;
  assign done_drop   = i_done_drop;
  assign data_take   = i_data_take;
  assign data_cancel = i_data_cancel;
  assign prep_slot   = i_prep_slot;
  assign sent_data   = i_sent_data;
  assign sent_slot   = i_sent_slot;
  assign page_take   = i_page_take;

  // Slots
  logic [DESC_LO_W-1:0]    desc_lo_r [SLOTS];
  logic [DESC_HI_W-1:0]    desc_hi_r [SLOTS];
  pkt_desc_t               desc [SLOTS];
  page_list_t              pages_r [SLOTS];
  logic [2:0]              npages_r [SLOTS];
  logic [31:0]             crc_r [SLOTS];
  logic [SLOTS-1:0]        used_r;
  logic [SLOTS-1:0]        complete_r;
  logic [SLOTS-1:0]        selected_r;
  logic [SLOTS-1:0][SLOTS-1:0] older_r;

  logic                    slot_avail;
  logic [SLOT_IDX_W-1:0]   slot_free;
  logic [SLOTS-1:0]        eligible;
  logic [SLOTS-1:0]        paused_staged;
  logic [SLOTS-1:0]        paused_any;
  logic [SLOTS-1:0]        discard_pick;
  logic                    stuck_pages;
  logic                    stuck_slots;
  logic                    data_avail;
  logic [SLOT_IDX_W-1:0]   data_slot;
  logic                    discard;
  logic [SLOT_IDX_W-1:0]   discard_slot;

  // Staging pages
  logic [PAGES-1:0]        page_free_r;
  logic [PAGES-1:0]        page_free_nxt;
  logic                    page_avail;
  logic [PAGE_W-1:0]       page_next;
  logic [PAGE_CNT_W-1:0]   pages_filling_r;
  logic [PAGE_CNT_W-1:0]   pages_staged_r;
  logic [PAGE_CNT_W-1:0]   pages_filling_nxt;
  logic [PAGE_CNT_W-1:0]   pages_staged_nxt;

  // Flushed QP and covered resends
  logic [SLOTS-1:0]        flush_hit;
  logic                    staged_drop;
  logic [SLOT_IDX_W-1:0]   staged_drop_slot;
  logic                    release_slot;
  logic [SLOT_IDX_W-1:0]   release_idx;
  logic                    acked_valid_r;
  logic                    acked_seen_r;
  logic [QP_W-1:0]         acked_qp_r;
  logic [PSN_W-1:0]        acked_psn_r;
  logic [SLOTS-1:0]        covered_r;
  logic [SLOTS-1:0]        covered_hit;
  logic                    pkt_covered;
  logic [SLOTS-1:0]        drop_hit;
  logic [SLOTS-1:0]        flush_release_r;
  logic [SLOTS-1:0]        release_hit;

  // Bytes returned to the commit cap
  logic [PAY_LEN_W-1:0]    freed_sent_r;
  logic [PAY_LEN_W-1:0]    freed_drop_r;
  logic [PAY_LEN_W-1:0]    freed_release_r;
  logic [COMMIT_W-1:0]     uncommit;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      desc[s] = pkt_desc_t'({desc_hi_r[s], desc_lo_r[s]});
    end
  end

  // Lowest free slot and page
  always_comb begin
    slot_avail = 1'b0;
    slot_free  = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (!used_r[s]) begin
        slot_avail = 1'b1;
        slot_free  = SLOT_IDX_W'(s);
      end
    end
    page_avail = 1'b0;
    page_next  = '0;
    for (int p = PAGES - 1; p >= 0; p--) begin
      if (page_free_r[p]) begin
        page_avail = 1'b1;
        page_next  = PAGE_W'(p);
      end
    end
  end

  // Oldest eligible frame and newest paused frame holding pages
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      eligible[s]      = complete_r[s] && !selected_r[s] && !drop_hit[s] && !xoff_r[desc[s].prio];
      paused_any[s]    = complete_r[s] && !selected_r[s] && !drop_hit[s] && xoff_r[desc[s].prio];
      paused_staged[s] = paused_any[s] && (npages_r[s] != '0);
    end
    data_avail   = |eligible;
    data_slot    = '0;
    discard_slot = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (eligible[s] && ((older_r[s] | ~eligible | (SLOTS'(1) << s)) == '1)) begin
        data_slot = SLOT_IDX_W'(s);
      end
      if (discard_pick[s] && ((older_r[s] & discard_pick) == '0)) begin
        discard_slot = SLOT_IDX_W'(s);
      end
    end
  end

  // Discard when R waits for a page (or the segmenter for a slot), nothing
  // can drain, and a paused frame holds what is missing.
  assign stuck_pages  = i_wait_page && !page_avail && (paused_staged != '0);
  assign stuck_slots  = i_slot_wait && !slot_avail && (paused_any != '0);
  assign discard_pick = stuck_pages ? paused_staged : paused_any;
  assign discard      = (stuck_pages || stuck_slots) && (selected_r == '0) && !data_avail
                        && i_loss_ready;

  // Frames of a flushed QP
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      flush_hit[s] = i_flush_valid && used_r[s] && (desc[s].qp == i_flush_qp);
    end
  end

  // Covered resends. Every ACK that advances a QP's cumulative PSN arrives here
  // a cycle late, and marks the QP's unstarted resends below it. A packet cut
  // later is checked against the latest ACK only, so a resend can still go out
  // when another QP's ACK came in between (the partner drops it as a duplicate).
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acked_valid_r <= 1'b0;
    end else begin
      acked_valid_r <= i_acked_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acked_seen_r <= 1'b0;
      acked_qp_r   <= '0;
      acked_psn_r  <= '0;
    end else if (i_acked_valid) begin
      acked_seen_r <= 1'b1;
      acked_qp_r   <= i_acked.qp;
      acked_psn_r  <= i_acked.acked_psn;
    end
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      covered_hit[s] = acked_valid_r && used_r[s] && desc[s].retx && (desc[s].qp == acked_qp_r)
                       && psn_lt(desc[s].psn, acked_psn_r);
    end
  end

  assign pkt_covered = acked_seen_r && pkt.retx && (pkt.qp == acked_qp_r) && psn_lt(pkt.psn, acked_psn_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      covered_r <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (pkt_valid && (pkt_slot == SLOT_IDX_W'(s))) begin
          covered_r[s] <= pkt_covered;
        end else if (covered_hit[s]) begin
          covered_r[s] <= 1'b1;
        end
      end
    end
  end

  assign drop_hit = flush_hit | covered_r;

  // Staged frames of the flushed QP and covered resends, released like a
  // discard but not reported. The flush match is registered first, to keep
  // the path manager's flush register off the page free list. A packet of the
  // flushed QP that completes meanwhile is staged, never chosen and released
  // here, and the flush is held until then.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_release_r <= '0;
    end else begin
      flush_release_r <= flush_hit;
    end
  end

  assign release_hit = (flush_release_r | covered_r) & complete_r & ~selected_r;

  always_comb begin
    staged_drop_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (release_hit[s]) begin
        staged_drop_slot = SLOT_IDX_W'(s);
      end
    end
  end

  assign staged_drop  = !discard && (release_hit != '0);
  assign release_slot = discard || staged_drop;
  assign release_idx  = discard ? discard_slot : staged_drop_slot;

  // Slot state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r     <= '0;
      complete_r <= '0;
      selected_r <= '0;
    end else begin
      if (pkt_valid) begin
        used_r[pkt_slot] <= 1'b1;
      end
      if (done_valid && !done_drop) begin
        complete_r[done.slot] <= 1'b1;
      end
      if (done_drop) begin
        used_r[done.slot] <= 1'b0;
      end
      if (data_take) begin
        selected_r[data_slot] <= 1'b1;
      end
      if (data_cancel) begin
        selected_r[prep_slot] <= 1'b0;
      end
      if (sent_data) begin
        used_r[sent_slot]     <= 1'b0;
        complete_r[sent_slot] <= 1'b0;
        selected_r[sent_slot] <= 1'b0;
      end
      if (release_slot) begin
        used_r[release_idx]     <= 1'b0;
        complete_r[release_idx] <= 1'b0;
      end
    end
  end

  // Slot contents and age
  always_ff @(posedge i_clk) begin
    if (pkt_valid) begin
      desc_lo_r[pkt_slot] <= pkt[DESC_LO_W-1:0];
      desc_hi_r[pkt_slot] <= pkt[DESC_W-1:DESC_LO_W];
    end
    if (done_valid) begin
      pages_r[done.slot]  <= done.pages;
      npages_r[done.slot] <= done.npages;
      crc_r[done.slot]    <= done.crc;
    end
    if (done_valid && !done_drop) begin
      for (int s = 0; s < SLOTS; s++) begin
        older_r[done.slot][s] <= 1'b0;
        older_r[s][done.slot] <= complete_r[s];
      end
    end
  end

  // Page free list
  always_comb begin
    page_free_nxt     = page_free_r;
    pages_filling_nxt = pages_filling_r;
    pages_staged_nxt  = pages_staged_r;
    if (page_take) begin
      page_free_nxt[page_next] = 1'b0;
      pages_filling_nxt = pages_filling_nxt + PAGE_CNT_W'(1);
    end
    if (done_valid) begin
      pages_filling_nxt = pages_filling_nxt - PAGE_CNT_W'(done.npages);
      if (done_drop) begin
        for (int i = 0; i < PKT_PAGES; i++) begin
          if (3'(i) < done.npages) begin
            page_free_nxt[done.pages[i]] = 1'b1;
          end
        end
      end else begin
        pages_staged_nxt = pages_staged_nxt + PAGE_CNT_W'(done.npages);
      end
    end
    if (sent_data) begin
      pages_staged_nxt = pages_staged_nxt - PAGE_CNT_W'(npages_r[sent_slot]);
      for (int i = 0; i < PKT_PAGES; i++) begin
        if (3'(i) < npages_r[sent_slot]) begin
          page_free_nxt[pages_r[sent_slot][i]] = 1'b1;
        end
      end
    end
    if (release_slot) begin
      pages_staged_nxt = pages_staged_nxt - PAGE_CNT_W'(npages_r[release_idx]);
      for (int i = 0; i < PKT_PAGES; i++) begin
        if (3'(i) < npages_r[release_idx]) begin
          page_free_nxt[pages_r[release_idx][i]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      page_free_r     <= '1;
      pages_filling_r <= '0;
      pages_staged_r  <= '0;
    end else begin
      page_free_r     <= page_free_nxt;
      pages_filling_r <= pages_filling_nxt;
      pages_staged_r  <= pages_staged_nxt;
    end
  end

  // Bytes no longer committed. The three lengths are registered first and
  // summed a cycle later, to keep the slot select off the adder and the sum
  // off the segmenter's adder. Returning bytes late only holds commit longer.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freed_sent_r    <= '0;
      freed_drop_r    <= '0;
      freed_release_r <= '0;
      uncommit        <= '0;
    end else begin
      freed_sent_r    <= sent_data ? desc[sent_slot].len : '0;
      freed_drop_r    <= done_drop ? desc[done.slot].len : '0;
      freed_release_r <= release_slot ? desc[release_idx].len : '0;
      uncommit        <= COMMIT_W'(freed_sent_r) + COMMIT_W'(freed_drop_r) + COMMIT_W'(freed_release_r);
    end
  end

  // Outputs
  assign o_slot_avail      = slot_avail;
  assign o_slot_free       = slot_free;
  assign o_fill_desc       = desc[i_fill_slot];
  assign o_page_avail      = page_avail;
  assign o_page_next       = page_next;
  assign o_done_qp         = desc[done.slot].qp;
  assign o_done_job_tag    = desc[done.slot].job_tag;
  assign o_done_sq_idx     = desc[done.slot].sq_idx;
  assign o_done_retx       = desc[done.slot].retx;
  assign o_done_psn        = desc[done.slot].psn;
  assign o_done_covered    = covered_r[done.slot];
  assign o_data_avail      = data_avail;
  assign o_data_slot       = data_slot;
  assign o_prep_desc       = desc[prep_slot];
  assign o_prep_pages      = pages_r[prep_slot];
  assign o_prep_crc        = crc_r[prep_slot];
  assign o_prep_drop       = drop_hit[prep_slot];
  assign o_flush_hit       = (flush_hit != '0);
  assign o_discard         = discard;
  assign o_discard_qp      = desc[discard_slot].qp;
  assign o_discard_psn     = desc[discard_slot].psn;
  assign o_release_covered = staged_drop && covered_r[staged_drop_slot] && !flush_release_r[staged_drop_slot];
  assign o_uncommit        = uncommit;
  assign o_used            = (used_r != '0);

  // Assertions
  a_staging_credit : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (PAGE_CNT_W'($countones(page_free_r)) + pages_filling_r + pages_staged_r) == PAGE_CNT_W'(PAGES));

  a_page_take_free : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    page_take |-> page_free_r[page_next]);

  a_slot_alloc_free : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pkt_valid |-> !used_r[pkt_slot]);

  a_select_complete : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    data_take |-> complete_r[data_slot] && !selected_r[data_slot]);

  a_sent_selected : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sent_data |-> selected_r[sent_slot] && complete_r[sent_slot]);

  a_flush_no_start : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    data_take |-> !flush_hit[data_slot]);

  a_covered_no_start : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    data_take |-> !covered_r[data_slot]);

  a_covered_resend_only : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (covered_r[done.slot] && done_valid) |-> desc[done.slot].retx);

  a_release_unselected : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    release_slot |-> complete_r[release_idx] && !selected_r[release_idx]);

endmodule
