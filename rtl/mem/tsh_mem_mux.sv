// Memory port: shares the AXI4 master between two readers and three writers.
// Reads are arbitrated round robin and their data is routed back by RID.
// Writes all use one AWID, so an owner FIFO written at address time tells
// which client the W channel serves next and which client each B response
// (returned in issue order) belongs to. Every channel passes a skid buffer,
// so no ready or data path runs between the AXI port and a client, and write
// responses reach their owner through a register. A client's address that
// loses arbitration waits in its own holding register, so the client's ready
// is a flop and an address granted at once loses no cycle.
module tsh_mem_mux
  import tsh_pkg::*;
#(
    parameter int W_ORDER_DEPTH = 8,
    // Room for every write in flight (32 placement, 80 CQE bursts, 4 MSI),
    // rounded up to a power of two so that the FIFO pointers never index past
    // the end
    parameter int B_ORDER_DEPTH = 128
) (
    input logic i_clk,
    input logic i_rst_n,

    // WQE reads
    input  logic   i_wqe_ar_valid,
    output logic   o_wqe_ar_ready,
    input  mem_a_t i_wqe_ar,
    output logic   o_wqe_r_valid,
    input  logic   i_wqe_r_ready,
    output mem_r_t o_wqe_r,

    // Payload reads
    input  logic   i_pay_ar_valid,
    output logic   o_pay_ar_ready,
    input  mem_a_t i_pay_ar,
    output logic   o_pay_r_valid,
    input  logic   i_pay_r_ready,
    output mem_r_t o_pay_r,

    // Placement writes
    input logic i_place_aw_valid,
    output logic o_place_aw_ready,
    input mem_a_t i_place_aw,
    input logic i_place_w_valid,
    output logic o_place_w_ready,
    input mem_w_t i_place_w,
    output logic o_place_b_valid,
    output logic [1:0] o_place_b_resp,

    // CQE writes
    input logic i_cqe_aw_valid,
    output logic o_cqe_aw_ready,
    input mem_a_t i_cqe_aw,
    input logic i_cqe_w_valid,
    output logic o_cqe_w_ready,
    input mem_w_t i_cqe_w,
    output logic o_cqe_b_valid,
    output logic [1:0] o_cqe_b_resp,

    // MSI writes
    input logic i_msi_aw_valid,
    output logic o_msi_aw_ready,
    input mem_a_t i_msi_aw,
    input logic i_msi_w_valid,
    output logic o_msi_w_ready,
    input mem_w_t i_msi_w,
    output logic o_msi_b_valid,
    output logic [1:0] o_msi_b_resp,

    // AXI4 master
    output logic o_mem_awvalid,
    input logic i_mem_awready,
    output logic [AXI_ID_W-1:0] o_mem_awid,
    output logic [ADDR_W-1:0] o_mem_awaddr,
    output logic [7:0] o_mem_awlen,
    output logic [2:0] o_mem_awsize,
    output logic [1:0] o_mem_awburst,
    output logic o_mem_wvalid,
    input logic i_mem_wready,
    output logic [DATA_W-1:0] o_mem_wdata,
    output logic [KEEP_W-1:0] o_mem_wstrb,
    output logic o_mem_wlast,
    input logic i_mem_bvalid,
    output logic o_mem_bready,
    input logic [AXI_ID_W-1:0] i_mem_bid,
    input logic [1:0] i_mem_bresp,
    output logic o_mem_arvalid,
    input logic i_mem_arready,
    output logic [AXI_ID_W-1:0] o_mem_arid,
    output logic [ADDR_W-1:0] o_mem_araddr,
    output logic [7:0] o_mem_arlen,
    output logic [2:0] o_mem_arsize,
    output logic [1:0] o_mem_arburst,
    input logic i_mem_rvalid,
    output logic o_mem_rready,
    input logic [AXI_ID_W-1:0] i_mem_rid,
    input logic [DATA_W-1:0] i_mem_rdata,
    input logic [1:0] i_mem_rresp,
    input logic i_mem_rlast,

    output logic o_idle
);

  localparam logic [2:0] AXI_SIZE_64B = 3'd6;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam int WRITERS = 3;
  localparam int READ_COUNT_W = 6;
  localparam int W_COUNT_W = $clog2(W_ORDER_DEPTH + 1);
  localparam int B_COUNT_W = $clog2(B_ORDER_DEPTH + 1);

  typedef enum logic [1:0] {
    OWNER_PLACE = 2'd0,
    OWNER_CQE   = 2'd1,
    OWNER_MSI   = 2'd2
  } owner_e;

  typedef struct packed {
    owner_e owner;
    logic [7:0] len;
  } w_order_t;

  typedef logic [READ_COUNT_W-1:0] read_count_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    mem_r_t beat;
  } r_beat_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    mem_a_t a;
  } ar_entry_t;

  // Read address
  logic wqe_ar_held_r;
  mem_a_t wqe_ar_held_data_r;
  logic wqe_ar_request;
  mem_a_t wqe_ar_data;
  logic pay_ar_held_r;
  mem_a_t pay_ar_held_data_r;
  logic pay_ar_request;
  mem_a_t pay_ar_data;
  logic wqe_ar_ready_r;
  logic pay_ar_ready_r;
  logic wqe_ar_held_nxt;
  logic pay_ar_held_nxt;
  logic ar_last_pay_nxt;
  logic ar_skid_ready;
  logic ar_out_valid;
  ar_entry_t ar_in;
  ar_entry_t ar_out;
  logic ar_open;
  logic ar_last_pay_r;
  logic ar_grant_wqe;
  logic ar_grant_pay;
  logic ar_fire;

  // Read data
  logic r_skid_ready;
  logic r_head_valid;
  r_beat_t r_in;
  r_beat_t r_head;
  logic r_head_ready;
  logic r_to_wqe;
  logic r_to_pay;
  logic r_fire;
  read_count_t wqe_reads_r;
  read_count_t pay_reads_r;

  // Write address
  logic aw_skid_ready;
  logic aw_out_valid;
  mem_a_t aw_out;
  logic aw_fire;
  logic [1:0] aw_pending_r;
  logic aw_open;
  logic [WRITERS-1:0] aw_in_valid;
  mem_a_t [WRITERS-1:0] aw_in;
  logic [WRITERS-1:0] aw_ready;
  logic [WRITERS-1:0] aw_ready_r;
  logic [WRITERS-1:0] aw_ready_nxt;
  logic [WRITERS-1:0] aw_held_r;
  logic [WRITERS-1:0] aw_held_nxt;
  owner_e aw_last_nxt;
  mem_a_t [WRITERS-1:0] aw_held_data_r;
  mem_a_t [WRITERS-1:0] aw_data;
  logic [WRITERS-1:0] aw_request;
  logic [WRITERS-1:0] aw_grant;
  owner_e aw_last_r;
  owner_e aw_pick;
  mem_a_t aw_pick_data;

  // Write responses
  logic b_valid_r;
  owner_e b_owner_r;
  logic [1:0] b_resp_r;

  // Owner FIFOs
  logic w_order_ready;
  logic w_order_valid;
  w_order_t w_order_head;
  w_order_t w_order_push;
  logic [W_COUNT_W-1:0] w_order_count;
  logic b_order_ready;
  logic b_order_valid;
  logic [1:0] b_order_head;
  logic [B_COUNT_W-1:0] b_order_count;

  // Write data
  logic w_head_issued;
  logic w_source_valid;
  mem_w_t w_source;
  logic w_skid_ready;
  logic w_take;
  logic w_out_valid;
  mem_w_t w_out;
  logic [7:0] w_beat_r;

  // Read address holding registers. A reader is not ready while it holds an
  // address, or while the other reader holds one that the round robin serves
  // first, so that no reader is taken twice while the other waits.
  assign o_wqe_ar_ready = i_rst_n && wqe_ar_ready_r;
  assign o_pay_ar_ready = i_rst_n && pay_ar_ready_r;
  assign wqe_ar_request = wqe_ar_held_r || (i_wqe_ar_valid && o_wqe_ar_ready);
  assign pay_ar_request = pay_ar_held_r || (i_pay_ar_valid && o_pay_ar_ready);
  assign wqe_ar_data = wqe_ar_held_r ? wqe_ar_held_data_r : i_wqe_ar;
  assign pay_ar_data = pay_ar_held_r ? pay_ar_held_data_r : i_pay_ar;
  assign wqe_ar_held_nxt = wqe_ar_request && !ar_grant_wqe;
  assign pay_ar_held_nxt = pay_ar_request && !ar_grant_pay;
  assign ar_last_pay_nxt = (ar_grant_wqe || ar_grant_pay) ? ar_grant_pay : ar_last_pay_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wqe_ar_held_r <= 1'b0;
      pay_ar_held_r <= 1'b0;
      wqe_ar_ready_r <= 1'b1;
      pay_ar_ready_r <= 1'b1;
    end else begin
      wqe_ar_held_r <= wqe_ar_held_nxt;
      pay_ar_held_r <= pay_ar_held_nxt;
      wqe_ar_ready_r <= !wqe_ar_held_nxt && !(pay_ar_held_nxt && !ar_last_pay_nxt);
      pay_ar_ready_r <= !pay_ar_held_nxt && !(wqe_ar_held_nxt && ar_last_pay_nxt);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!wqe_ar_held_r) begin
      wqe_ar_held_data_r <= i_wqe_ar;
    end
    if (!pay_ar_held_r) begin
      pay_ar_held_data_r <= i_pay_ar;
    end
  end

  // Read address: round robin between WQE and payload reads
  assign ar_open = ar_skid_ready;
  assign ar_grant_wqe = i_rst_n && ar_open && wqe_ar_request && (!pay_ar_request || ar_last_pay_r);
  assign ar_grant_pay = i_rst_n && ar_open && pay_ar_request && !ar_grant_wqe;
  assign ar_fire = o_mem_arvalid && i_mem_arready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_last_pay_r <= 1'b0;
    end else if (ar_grant_wqe || ar_grant_pay) begin
      ar_last_pay_r <= ar_grant_pay;
    end
  end

  assign ar_in.id = ar_grant_wqe ? ARID_WQE : ARID_PAYLOAD;
  assign ar_in.a  = ar_grant_wqe ? wqe_ar_data : pay_ar_data;

  tsh_skid #(
      .WIDTH($bits(ar_entry_t))
  ) u_ar_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(ar_grant_wqe || ar_grant_pay),
      .o_ready(ar_skid_ready),
      .i_data (ar_in),
      .o_valid(ar_out_valid),
      .i_ready(i_mem_arready),
      .o_data (ar_out)
  );

  assign o_mem_arvalid = i_rst_n && ar_out_valid;
  assign o_mem_arid = ar_out.id;
  assign o_mem_araddr = ar_out.a.addr;
  assign o_mem_arlen = ar_out.a.len;
  assign o_mem_arsize = AXI_SIZE_64B;
  assign o_mem_arburst = AXI_BURST_INCR;

  // Read data: registered, then routed by RID to the addressed client
  assign o_mem_rready = i_rst_n && r_skid_ready;
  assign r_fire = i_mem_rvalid && o_mem_rready;
  assign r_in.id = i_mem_rid;
  assign r_in.beat.data = i_mem_rdata;
  assign r_in.beat.resp = i_mem_rresp;
  assign r_in.beat.last = i_mem_rlast;

  tsh_skid #(
      .WIDTH($bits(r_beat_t))
  ) u_r_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_rst_n && i_mem_rvalid),
      .o_ready(r_skid_ready),
      .i_data (r_in),
      .o_valid(r_head_valid),
      .i_ready(r_head_ready),
      .o_data (r_head)
  );

  assign r_to_wqe = (r_head.id == ARID_WQE);
  assign r_to_pay = (r_head.id == ARID_PAYLOAD);
  assign o_wqe_r_valid = i_rst_n && r_head_valid && r_to_wqe;
  assign o_pay_r_valid = i_rst_n && r_head_valid && r_to_pay;
  assign r_head_ready = (r_to_wqe && i_wqe_r_ready) || (r_to_pay && i_pay_r_ready);
  assign o_wqe_r = r_head.beat;
  assign o_pay_r = r_head.beat;

  // Bursts outstanding per read ID
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wqe_reads_r <= '0;
      pay_reads_r <= '0;
    end else begin
      wqe_reads_r <= wqe_reads_r + read_count_t'(ar_fire && (ar_out.id == ARID_WQE))
                     - read_count_t'(r_fire && i_mem_rlast && (i_mem_rid == ARID_WQE));
      pay_reads_r <= pay_reads_r + read_count_t'(ar_fire && (ar_out.id == ARID_PAYLOAD))
                     - read_count_t'(r_fire && i_mem_rlast && (i_mem_rid == ARID_PAYLOAD));
    end
  end

  // Write address holding registers. As for reads, a writer is not ready while
  // a held address of a writer that the round robin serves first waits.
  assign aw_in_valid = {i_msi_aw_valid, i_cqe_aw_valid, i_place_aw_valid};
  assign aw_in = {i_msi_aw, i_cqe_aw, i_place_aw};
  assign aw_ready = i_rst_n ? aw_ready_r : '0;
  assign aw_request = aw_held_r | (aw_in_valid & aw_ready);
  assign aw_held_nxt = aw_request & ~aw_grant;
  assign aw_last_nxt = (|aw_grant) ? aw_pick : aw_last_r;

  // Ready unless an earlier turn holds an address
  always_comb begin
    for (int c = 0; c < WRITERS; c++) begin
      aw_ready_nxt[c] = !aw_held_nxt[c];
      for (int o = 0; o < WRITERS; o++) begin
        if (aw_held_nxt[o] && (((o - int'(aw_last_nxt) + 2) % WRITERS) < ((c - int'(aw_last_nxt) + 2) % WRITERS))) begin
          aw_ready_nxt[c] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < WRITERS; c++) begin
      aw_data[c] = aw_held_r[c] ? aw_held_data_r[c] : aw_in[c];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r  <= '0;
      aw_ready_r <= '1;
    end else begin
      aw_held_r  <= aw_held_nxt;
      aw_ready_r <= aw_ready_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < WRITERS; c++) begin
      if (!aw_held_r[c]) begin
        aw_held_data_r[c] <= aw_in[c];
      end
    end
  end

  // Write address: round robin over placement, CQE, MSI. An address is taken
  // only when both owner FIFOs have room, because they are written then.
  assign aw_open = i_rst_n && aw_skid_ready && w_order_ready && b_order_ready;

  always_comb begin
    aw_pick = OWNER_PLACE;
    case (aw_last_r)
      OWNER_PLACE: begin
        if (aw_request[OWNER_CQE]) aw_pick = OWNER_CQE;
        else if (aw_request[OWNER_MSI]) aw_pick = OWNER_MSI;
        else aw_pick = OWNER_PLACE;
      end
      OWNER_CQE: begin
        if (aw_request[OWNER_MSI]) aw_pick = OWNER_MSI;
        else if (aw_request[OWNER_PLACE]) aw_pick = OWNER_PLACE;
        else aw_pick = OWNER_CQE;
      end
      default: begin
        if (aw_request[OWNER_PLACE]) aw_pick = OWNER_PLACE;
        else if (aw_request[OWNER_CQE]) aw_pick = OWNER_CQE;
        else aw_pick = OWNER_MSI;
      end
    endcase
    aw_pick_data = aw_data[aw_pick];
  end

  always_comb begin
    aw_grant = '0;
    if (aw_open && (|aw_request)) begin
      aw_grant[aw_pick] = 1'b1;
    end
  end

  assign o_place_aw_ready = aw_ready[OWNER_PLACE];
  assign o_cqe_aw_ready = aw_ready[OWNER_CQE];
  assign o_msi_aw_ready = aw_ready[OWNER_MSI];

  // Addresses taken but not yet accepted by the port, at most the two of the skid buffer
  assign aw_fire = o_mem_awvalid && i_mem_awready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_last_r <= OWNER_MSI;
      aw_pending_r <= '0;
    end else begin
      if (|aw_grant) begin
        aw_last_r <= aw_pick;
      end
      aw_pending_r <= aw_pending_r + 2'(|aw_grant) - 2'(aw_fire);
    end
  end

  tsh_skid #(
      .WIDTH($bits(mem_a_t))
  ) u_aw_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(|aw_grant),
      .o_ready(aw_skid_ready),
      .i_data (aw_pick_data),
      .o_valid(aw_out_valid),
      .i_ready(i_mem_awready),
      .o_data (aw_out)
  );

  assign o_mem_awvalid = i_rst_n && aw_out_valid;
  assign o_mem_awid = AWID_ALL;
  assign o_mem_awaddr = aw_out.addr;
  assign o_mem_awlen = aw_out.len;
  assign o_mem_awsize = AXI_SIZE_64B;
  assign o_mem_awburst = AXI_BURST_INCR;

  // Owner FIFOs
  assign w_order_push.owner = aw_pick;
  assign w_order_push.len = aw_pick_data.len;

  tsh_fifo #(
      .WIDTH($bits(w_order_t)),
      .DEPTH(W_ORDER_DEPTH)
  ) u_w_order (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(|aw_grant),
      .o_push_ready(w_order_ready),
      .i_push_data(w_order_push),
      .o_pop_valid(w_order_valid),
      .i_pop_ready(w_take && w_source.last),
      .o_pop_data(w_order_head),
      .o_count(w_order_count)
  );

  tsh_fifo #(
      .WIDTH($bits(owner_e)),
      .DEPTH(B_ORDER_DEPTH)
  ) u_b_order (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(|aw_grant),
      .o_push_ready(b_order_ready),
      .i_push_data(aw_pick),
      .o_pop_valid(b_order_valid),
      .i_pop_ready(i_mem_bvalid),
      .o_pop_data(b_order_head),
      .o_count(b_order_count)
  );

  // Write data: the head owner's beats, once its address has left. The
  // newest owner entries belong to the addresses still in the skid buffer.
  assign w_head_issued = w_order_valid && (w_order_count > W_COUNT_W'(aw_pending_r));

  always_comb begin
    case (w_order_head.owner)
      OWNER_CQE: begin
        w_source_valid = i_cqe_w_valid;
        w_source = i_cqe_w;
      end
      OWNER_MSI: begin
        w_source_valid = i_msi_w_valid;
        w_source = i_msi_w;
      end
      default: begin
        w_source_valid = i_place_w_valid;
        w_source = i_place_w;
      end
    endcase
  end

  // A beat is taken into the W skid buffer, and the owner FIFO moves on at the
  // last beat taken
  assign w_take = i_rst_n && w_head_issued && w_source_valid && w_skid_ready;
  assign o_place_w_ready = i_rst_n && w_head_issued && (w_order_head.owner == OWNER_PLACE) && w_skid_ready;
  assign o_cqe_w_ready = i_rst_n && w_head_issued && (w_order_head.owner == OWNER_CQE) && w_skid_ready;
  assign o_msi_w_ready = i_rst_n && w_head_issued && (w_order_head.owner == OWNER_MSI) && w_skid_ready;

  tsh_skid #(
      .WIDTH($bits(mem_w_t))
  ) u_w_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(w_take),
      .o_ready(w_skid_ready),
      .i_data (w_source),
      .o_valid(w_out_valid),
      .i_ready(i_mem_wready),
      .o_data (w_out)
  );

  assign o_mem_wvalid = i_rst_n && w_out_valid;
  assign o_mem_wdata  = w_out.data;
  assign o_mem_wstrb  = w_out.strb;
  assign o_mem_wlast  = w_out.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_beat_r <= '0;
    end else if (w_take) begin
      w_beat_r <= w_source.last ? '0 : w_beat_r + 8'd1;
    end
  end

  // Write responses, in issue order, registered on the way to their owner
  assign o_mem_bready = i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= i_mem_bvalid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_mem_bvalid) begin
      b_owner_r <= owner_e'(b_order_head);
      b_resp_r  <= i_mem_bresp;
    end
  end

  assign o_place_b_valid = i_rst_n && b_valid_r && (b_owner_r == OWNER_PLACE);
  assign o_cqe_b_valid = i_rst_n && b_valid_r && (b_owner_r == OWNER_CQE);
  assign o_msi_b_valid = i_rst_n && b_valid_r && (b_owner_r == OWNER_MSI);
  assign o_place_b_resp = b_resp_r;
  assign o_cqe_b_resp = b_resp_r;
  assign o_msi_b_resp = b_resp_r;

  // Idle: no address held or in a skid buffer, no response owed or on its
  // way. A write in the address register already has its B owner entry.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_idle <= 1'b0;
    end else begin
      o_idle <= !wqe_ar_held_r && !pay_ar_held_r && (aw_held_r == '0) && !ar_out_valid
                && (wqe_reads_r == '0) && (pay_reads_r == '0) && !r_head_valid && !b_order_valid
                && !b_valid_r;
    end
  end

  // Checks
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_mem_arvalid && !i_mem_arready) |=> (o_mem_arvalid && $stable(
      {o_mem_arid, o_mem_araddr, o_mem_arlen}
  )));

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_mem_awvalid && !i_mem_awready) |=> (o_mem_awvalid && $stable(
      {o_mem_awaddr, o_mem_awlen}
  )));

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_mem_wvalid && !i_mem_wready) |=> (o_mem_wvalid && $stable(
      {o_mem_wdata, o_mem_wstrb, o_mem_wlast}
  )));

  a_ar_held_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wqe_ar_held_r && !ar_grant_wqe) |=> (wqe_ar_held_r && $stable(wqe_ar_held_data_r)));

  a_aw_held_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (aw_held_r[OWNER_PLACE] && !aw_grant[OWNER_PLACE]) |=> (aw_held_r[OWNER_PLACE]
                                                           && $stable(aw_held_data_r[OWNER_PLACE])));

  a_w_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_take |-> (w_source.last == (w_beat_r == w_order_head.len)));

  a_b_after_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mem_bvalid |-> (b_order_valid && (i_mem_bid == AWID_ALL)
                      && (b_order_count > B_COUNT_W'(aw_pending_r))));

  a_r_known_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mem_rvalid |-> (((i_mem_rid == ARID_WQE) && (wqe_reads_r != '0))
                      || ((i_mem_rid == ARID_PAYLOAD) && (pay_reads_r != '0))));

  a_r_routed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_head_valid |-> $onehot(
      {o_wqe_r_valid, o_pay_r_valid}
  ));

  a_reads_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(&wqe_reads_r) && !(&pay_reads_r));

  a_w_order_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    B_COUNT_W'(w_order_count) <= b_order_count);

  a_aw_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (aw_pending_r <= 2'd2) && ((aw_pending_r != '0) == aw_out_valid));

  a_quiet_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n |-> !(o_wqe_ar_ready || o_pay_ar_ready || o_place_aw_ready || o_cqe_aw_ready || o_msi_aw_ready
                   || o_place_w_ready || o_cqe_w_ready || o_msi_w_ready || o_mem_bready || o_mem_rready
                   || o_wqe_r_valid || o_pay_r_valid || o_place_b_valid || o_cqe_b_valid || o_msi_b_valid));

endmodule
