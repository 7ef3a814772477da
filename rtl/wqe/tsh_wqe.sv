// WQE fetch. A fetch request takes a free slot of its kind (56 for new data,
// 8 for retransmission) and one of 8 read tags, and reads the 64-byte WQE as
// one beat. Reads return in order, so a FIFO of pending requests pairs each R
// beat with its slot. The beat is parsed and checked, the slot written, and the
// result returned to the scheduler; a failed read or a malformed WQE frees the
// slot and is also reported to the path manager.
module tsh_wqe
  import tsh_pkg::*;
(
  input  logic              i_clk,
  input  logic              i_rst_n,
  input  port_cfg_t         i_cfg,

  input  logic              i_fetch_valid,
  output logic              o_fetch_ready,
  input  fetch_req_t        i_fetch,

  output logic              o_fetched_valid,
  input  logic              i_fetched_ready,
  output fetch_done_t       o_fetched,

  input  logic              i_slot_rd_valid,
  input  logic [SLOT_W-1:0] i_slot_rd_slot,
  output wqe_t              o_slot_rd_data,

  input  logic              i_slot_free_valid,
  input  logic [SLOT_W-1:0] i_slot_free_slot,

  output logic              o_ar_valid,
  input  logic              i_ar_ready,
  output mem_a_t            o_ar,

  input  logic              i_r_valid,
  output logic              o_r_ready,
  input  mem_r_t            i_r,

  output logic              o_ahead_room,

  output logic              o_err_valid,
  input  logic              i_err_ready,
  output err_req_t          o_err,

  output cnt_vec_t          o_cnt
);

  localparam int NEW_SLOTS = WQE_SLOTS - WQE_SLOTS_RETX;
  localparam int WQE_W = $bits(wqe_t);
  localparam int OUT_DEPTH = 2;
  localparam logic [LEN_W-1:0] MAX_LENGTH = 32'h8000_0000;
  localparam int AHEAD_RESERVE = 16;
  localparam int AR_DEPTH = 2;
  localparam int PEND_W = $clog2(WQE_READS + 1);
  localparam int AR_CNT_W = $clog2(AR_DEPTH + 1);

  typedef logic [WQE_SLOTS-1:0] slot_vec_t;

  typedef struct packed {
    logic [QP_W-1:0] qp;
    logic [SLOT_W-1:0] slot;
    logic [SQ_IDX_W-1:0] sq_idx;
    logic retx;
    logic urgent;
    logic ahead;
  } pending_t;

  typedef struct packed {
    pending_t req;
    wqe_t wqe;
    status_e status;
  } parse_t;

  // Slot pools
  slot_vec_t free_r;
  slot_vec_t free_nxt;
  slot_vec_t fetching_r;
  slot_vec_t fetching_nxt;
  slot_vec_t occupied_r;
  slot_vec_t occupied_nxt;
  logic run_r;

  logic new_found;
  logic [SLOT_W-1:0] new_slot;
  logic retx_found;
  logic retx_spare;
  logic [SLOT_W-1:0] retx_slot;
  logic [WQE_SLOTS_RETX-1:0] retx_free;
  logic kind_found;
  logic [SLOT_W-1:0] alloc_slot;

  // Fetch accept and read issue
  logic fetch_ready_r;
  logic fetch_ready_nxt;
  logic fetch_waits;
  logic new_found_nxt;
  logic [WQE_SLOTS_RETX-1:0] retx_free_nxt;
  logic retx_found_nxt;
  logic retx_spare_nxt;
  logic kind_next;
  logic [PEND_W-1:0] pend_count_nxt;
  logic [AR_CNT_W-1:0] ar_count;
  logic [AR_CNT_W-1:0] ar_count_nxt;
  logic ar_push_ready;
  mem_a_t ar_push_data;
  logic fetch_fire;
  logic ar_fire;

  // Pending reads
  logic pend_push_ready;
  logic pend_pop_valid;
  logic pend_pop;
  pending_t pend_push_data;
  pending_t pend_head;
  logic [$clog2(WQE_READS+1)-1:0] pend_count;

  // Parse stage
  logic r_fire;
  logic parse_in_ready;
  logic parse_valid;
  parse_t parse;
  parse_t beat_parse;
  logic [1:0] parse_count_r;
  wqe_t beat_wqe;
  logic beat_malformed;
  status_e beat_status;
  logic parse_advance;
  logic parse_ok;

  // Slot RAM
  logic ram_en;
  logic ram_we;
  logic [SLOT_W-1:0] ram_addr;
  logic [WQE_W-1:0] ram_rdata;

  // Outputs
  logic done_push_ready;
  logic err_push_ready;
  fetch_done_t done_push_data;
  err_req_t err_push_data;
  logic [$clog2(OUT_DEPTH+1)-1:0] done_count;
  logic [$clog2(OUT_DEPTH+1)-1:0] err_count;

  // Free slot search, lowest index first
  always_comb begin
    new_found = 1'b0;
    new_slot = '0;
    for (int i = NEW_SLOTS - 1; i >= 0; i--) begin
      if (free_r[i]) begin
        new_found = 1'b1;
        new_slot = SLOT_W'(i);
      end
    end
    retx_found = 1'b0;
    retx_slot = '0;
    for (int i = WQE_SLOTS - 1; i >= NEW_SLOTS; i--) begin
      if (free_r[i]) begin
        retx_found = 1'b1;
        retx_slot = SLOT_W'(i);
      end
    end
  end

  // The last free retransmit slot is kept for an urgent fetch (a migration
  // resend), so that fetch never waits for an ordinary piece to finish.
  assign retx_free  = free_r[WQE_SLOTS-1:NEW_SLOTS];
  assign retx_spare = ((retx_free & (retx_free - 1'b1)) != '0);
  assign kind_found = !i_fetch.retx ? new_found : i_fetch.urgent ? retx_found : retx_spare;
  assign alloc_slot = i_fetch.retx ? retx_slot : new_slot;

  // Fetch accept: a slot of the kind, a read tag and room for the address.
  // The ready is decided a cycle ahead from the next slot state. A fetch that
  // waits is held unchanged, so its own kind decides. A new offer could be of
  // any kind and needs a slot of every kind, which costs it a cycle only while
  // some kind runs short.
  assign retx_free_nxt = free_nxt[WQE_SLOTS-1:NEW_SLOTS];
  assign new_found_nxt = (free_nxt[NEW_SLOTS-1:0] != '0);
  assign retx_found_nxt = (retx_free_nxt != '0);
  assign retx_spare_nxt = ((retx_free_nxt & (retx_free_nxt - 1'b1)) != '0);
  assign fetch_waits = i_fetch_valid && !fetch_fire;

  always_comb begin
    if (!fetch_waits) begin
      kind_next = new_found_nxt && retx_spare_nxt;
    end else if (!i_fetch.retx) begin
      kind_next = new_found_nxt;
    end else if (i_fetch.urgent) begin
      kind_next = retx_found_nxt;
    end else begin
      kind_next = retx_spare_nxt;
    end
  end

  assign pend_count_nxt = pend_count + PEND_W'(fetch_fire) - PEND_W'(pend_pop);
  assign ar_count_nxt = ar_count + AR_CNT_W'(fetch_fire) - AR_CNT_W'(ar_fire);
  assign fetch_ready_nxt = !i_cfg.quiesce && kind_next && (pend_count_nxt < PEND_W'(WQE_READS))
                        && (ar_count_nxt < AR_CNT_W'(AR_DEPTH));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_ready_r <= 1'b0;
    end else begin
      fetch_ready_r <= fetch_ready_nxt;
    end
  end

  assign o_fetch_ready = fetch_ready_r;
  assign fetch_fire = i_fetch_valid && o_fetch_ready;
  assign ar_fire = o_ar_valid && i_ar_ready;

  assign ar_push_data.addr = {i_fetch.addr[ADDR_W-1:6], 6'b0};
  assign ar_push_data.len = 8'd0;

  tsh_fifo #(
    .WIDTH($bits(mem_a_t)),
    .DEPTH(AR_DEPTH)
  ) u_ar (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(fetch_fire),
    .o_push_ready(ar_push_ready),
    .i_push_data(ar_push_data),
    .o_pop_valid(o_ar_valid),
    .i_pop_ready(i_ar_ready),
    .o_pop_data(o_ar),
    .o_count(ar_count)
  );

  assign pend_push_data.qp = i_fetch.qp;
  assign pend_push_data.slot = alloc_slot;
  assign pend_push_data.sq_idx = i_fetch.sq_idx;
  assign pend_push_data.retx = i_fetch.retx;
  assign pend_push_data.urgent = i_fetch.urgent;
  assign pend_push_data.ahead = i_fetch.ahead;

  tsh_fifo #(
    .WIDTH($bits(pending_t)),
    .DEPTH(WQE_READS)
  ) u_pending (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(fetch_fire),
    .o_push_ready(pend_push_ready),
    .i_push_data(pend_push_data),
    .o_pop_valid(pend_pop_valid),
    .i_pop_ready(pend_pop),
    .o_pop_data(pend_head),
    .o_count(pend_count)
  );

  // WQE parse and check
  always_comb begin
    beat_wqe.opcode = wr_opcode_e'(i_r.data[7:0]);
    beat_wqe.imm = i_r.data[63:32];
    beat_wqe.local_addr = i_r.data[64+:ADDR_W];
    beat_wqe.remote_addr = i_r.data[191:128];
    beat_wqe.rkey = i_r.data[223:192];
    beat_wqe.length = i_r.data[255:224];

    beat_malformed = (i_r.data[7:1] != '0)
                  || (i_r.data[31:8] != '0)
                  || (i_r.data[127:112] != '0)
                  || (i_r.data[511:256] != '0)
                  || (i_r.data[255:224] > MAX_LENGTH);

    if (i_r.resp != AXI_OKAY) begin
      beat_status = ST_LOCAL_READ_ERR;
    end else if (beat_malformed) begin
      beat_status = ST_MALFORMED_WQE;
    end else begin
      beat_status = ST_OK;
    end
  end

  // Parsed beats wait in a skid buffer, so R ready comes from flops and not
  // from the slot read that can hold the parse stage.
  assign o_r_ready = run_r && pend_pop_valid && parse_in_ready;
  assign r_fire = i_r_valid && o_r_ready;
  assign pend_pop = r_fire;

  assign beat_parse.req = pend_head;
  assign beat_parse.wqe = beat_wqe;
  assign beat_parse.status = beat_status;

  tsh_skid #(
    .WIDTH($bits(parse_t))
  ) u_parse (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(r_fire),
    .o_ready(parse_in_ready),
    .i_data(beat_parse),
    .o_valid(parse_valid),
    .i_ready(parse_advance),
    .o_data(parse)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parse_count_r <= '0;
    end else if (r_fire && !parse_advance) begin
      parse_count_r <= parse_count_r + 2'd1;
    end else if (parse_advance && !r_fire) begin
      parse_count_r <= parse_count_r - 2'd1;
    end
  end

  // Slot write waits for a cycle without a slot read, because the scheduler
  // expects read data exactly one cycle after its request.
  assign parse_ok = (parse.status == ST_OK);
  assign parse_advance = parse_valid && done_push_ready
                      && (parse_ok ? !i_slot_rd_valid : err_push_ready);

  assign ram_en = i_rst_n && (i_slot_rd_valid || (parse_advance && parse_ok));
  assign ram_we = !i_slot_rd_valid;
  assign ram_addr = i_slot_rd_valid ? i_slot_rd_slot : parse.req.slot;

  tsh_ram_sp #(
    .WIDTH(WQE_W),
    .DEPTH(WQE_SLOTS)
  ) u_slots (
    .i_clk(i_clk),
    .i_en(ram_en),
    .i_we(ram_we),
    .i_addr(ram_addr),
    .i_wdata(parse.wqe),
    .o_rdata(ram_rdata)
  );

  assign o_slot_rd_data = ram_rdata;

  // Results
  assign done_push_data.qp = parse.req.qp;
  assign done_push_data.slot = parse.req.slot;
  assign done_push_data.sq_idx = parse.req.sq_idx;
  assign done_push_data.retx = parse.req.retx;
  assign done_push_data.urgent = parse.req.urgent;
  assign done_push_data.ahead = parse.req.ahead;
  assign done_push_data.status = parse.status;

  assign err_push_data.qp = parse.req.qp;
  assign err_push_data.status = parse.status;
  assign err_push_data.has_idx = 1'b1;
  assign err_push_data.sq_idx = parse.req.sq_idx;
  assign err_push_data.resend = 1'b0;
  assign err_push_data.psn = '0;

  tsh_fifo #(
    .WIDTH($bits(fetch_done_t)),
    .DEPTH(OUT_DEPTH)
  ) u_done (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(parse_advance),
    .o_push_ready(done_push_ready),
    .i_push_data(done_push_data),
    .o_pop_valid(o_fetched_valid),
    .i_pop_ready(i_fetched_ready),
    .o_pop_data(o_fetched),
    .o_count(done_count)
  );

  tsh_fifo #(
    .WIDTH($bits(err_req_t)),
    .DEPTH(OUT_DEPTH)
  ) u_err (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(parse_advance && !parse_ok),
    .o_push_ready(err_push_ready),
    .i_push_data(err_push_data),
    .o_pop_valid(o_err_valid),
    .i_pop_ready(i_err_ready),
    .o_pop_data(o_err),
    .o_count(err_count)
  );

  // Slot state: free, fetching or occupied
  always_comb begin
    free_nxt = free_r;
    fetching_nxt = fetching_r;
    occupied_nxt = occupied_r;
    if (fetch_fire) begin
      free_nxt[alloc_slot] = 1'b0;
      fetching_nxt[alloc_slot] = 1'b1;
    end
    if (parse_advance) begin
      fetching_nxt[parse.req.slot] = 1'b0;
      if (parse_ok) begin
        occupied_nxt[parse.req.slot] = 1'b1;
      end else begin
        free_nxt[parse.req.slot] = 1'b1;
      end
    end
    if (i_slot_free_valid && occupied_r[i_slot_free_slot]) begin
      occupied_nxt[i_slot_free_slot] = 1'b0;
      free_nxt[i_slot_free_slot] = 1'b1;
    end
  end

  // Read-ahead room. The scheduler registers it once more, so it is two
  // cycles late, which the reserve covers.
  logic ahead_room_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_room_r <= 1'b0;
    end else begin
      ahead_room_r <= ($countones(free_r[NEW_SLOTS-1:0]) >= AHEAD_RESERVE);
    end
  end

  assign o_ahead_room = ahead_room_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
      free_r <= '1;
      fetching_r <= '0;
      occupied_r <= '0;
    end else begin
      run_r <= 1'b1;
      free_r <= free_nxt;
      fetching_r <= fetching_nxt;
      occupied_r <= occupied_nxt;
    end
  end

  assign o_cnt = '0;

  // Slot credit loop: every slot is in exactly one of the three states
  a_slot_partition : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((free_r | fetching_r | occupied_r) == '1)
    && ((free_r & fetching_r) == '0)
    && ((free_r & occupied_r) == '0)
    && ((fetching_r & occupied_r) == '0));

  a_slot_kind : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fetch_fire |-> kind_found && ((int'(alloc_slot) >= NEW_SLOTS) == i_fetch.retx)
                   && free_r[alloc_slot]);

  a_fetch_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fetch_fire |-> run_r && pend_push_ready && ar_push_ready);

  a_fetch_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_fetch_valid && !o_fetch_ready) |=> (!i_fetch_valid || $stable(i_fetch)));

  a_urgent_slot_kept : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (fetch_fire && i_fetch.retx && !i_fetch.urgent) |-> ($countones(retx_free) >= 2));

  a_free_occupied : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_slot_free_valid |-> occupied_r[i_slot_free_slot]);

  a_read_tags : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'(pend_count) <= WQE_READS)
    && (int'(pend_count) + int'(parse_count_r) == $countones(fetching_r)));

  a_r_expected : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_r_valid && o_r_ready) |-> i_r.last);

  a_ar_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ar_valid && !i_ar_ready) |=> (o_ar_valid && $stable(o_ar)));

  a_out_counts : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'(done_count) <= OUT_DEPTH) && (int'(err_count) <= OUT_DEPTH));

endmodule
