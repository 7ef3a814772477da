// Idle cycles of the transmit MAC port by cause, bound into every engine and enabled by +IDLE_CAUSES
bind tsh_rdma tb_idle_causes u_idle_causes (
  .i_clk(i_clk),
  .i_rst_n(i_rst_n),
  .i_tvalid(o_tx_tvalid),
  .i_tready(i_tx_tready),
  .i_xoff(i_xoff),
  .i_op_busy(u_sched.op_busy),
  .i_cache_wait((u_sched.o_ctx_req_valid && !u_sched.i_ctx_req_ready) || u_sched.rsp_waiting
                || (u_sched.o_ctx_wr_valid && !u_sched.i_ctx_wr_ready)),
  .i_ready_nonempty(u_sched.ready_nonempty),
  .i_fetch_nonempty(u_sched.fetch_nonempty),
  .i_job_valid(job_valid),
  .i_new_fetch_waits(u_sched.new_fetch_busy && !(fetch_valid && fetch_ready)),
  .i_ctx_state(u_ctx.state_r),
  .i_wqe_reads(u_wqe.pend_count),
  .i_wqe_new_free(u_wqe.free_r[tsh_pkg::WQE_SLOTS-tsh_pkg::WQE_SLOTS_RETX-1:0]),
  .i_read_state(u_tx.u_read.state_r),
  .i_payload_reads(u_tx.u_read.reads_r),
  .i_commit_room(u_tx.u_read.room_r),
  .i_read_take(u_tx.u_read.take_r),
  .i_wait_page(u_tx.wait_page),
  .i_slot_wait(u_tx.seg_slot_wait),
  .i_read_busy(u_tx.read_busy),
  .i_slots_used(u_tx.slots_used)
);

module tb_idle_causes
  import tsh_pkg::*;
(
  input logic                         i_clk,
  input logic                         i_rst_n,
  input logic                         i_tvalid,
  input logic                         i_tready,
  input logic [NUM_PRIO-1:0]          i_xoff,
  input logic                         i_op_busy,
  input logic                         i_cache_wait,
  input logic                         i_ready_nonempty,
  input logic                         i_fetch_nonempty,
  input logic                         i_job_valid,
  input logic                         i_new_fetch_waits,
  input logic [1:0]                   i_ctx_state,
  input logic [$clog2(WQE_READS+1)-1:0] i_wqe_reads,
  input logic [WQE_SLOTS-WQE_SLOTS_RETX-1:0] i_wqe_new_free,
  input logic [2:0]                   i_read_state,
  input logic [4:0]                   i_payload_reads,
  input logic [16:0]                  i_commit_room,
  input logic [12:0]                  i_read_take,
  input logic                         i_wait_page,
  input logic                         i_slot_wait,
  input logic                         i_read_busy,
  input logic                         i_slots_used
);

  // State encodings of tsh_ctx and tsh_tx_read, by number
  localparam logic [1:0] CTX_READ = 2'd2;
  localparam logic [1:0] CTX_FILL = 2'd3;
  localparam logic [2:0] READ_IDLE = 3'd0;
  localparam logic [2:0] READ_ISSUE = 3'd4;

  typedef enum int {
    C_SCHEDULER,
    C_CACHE_HIT,
    C_CACHE_MISS,
    C_WQE_TAG,
    C_WQE_SLOT,
    C_PAYLOAD_READS,
    C_STAGING,
    C_PAYLOAD_IN_FLIGHT,
    C_WQE_IN_FLIGHT,
    C_NOTHING_TO_PICK,
    C_OTHER,
    C_COUNT
  } cause_e;

  bit enabled;
  longint from_cycle;
  longint to_cycle;
  longint cycle;
  longint counted;
  longint idle;
  longint idle_work;
  longint starved;
  longint mac_count[C_COUNT];
  longint starved_count[C_COUNT];

  initial begin
    enabled = $test$plusargs("IDLE_CAUSES");
    from_cycle = 0;
    to_cycle = -1;
    void'($value$plusargs("IDLE_CAUSES_FROM=%d", from_cycle));
    void'($value$plusargs("IDLE_CAUSES_TO=%d", to_cycle));
  end

  // Conditions of one cycle
  logic mac_idle;
  logic has_work;
  logic wants_job;
  logic op_busy;
  logic op_cache;
  logic miss;
  logic wqe_tag;
  logic wqe_slot;
  logic read_blocked;
  logic staging_full;
  cause_e cause;

  assign mac_idle = i_tready && !i_tvalid && (i_xoff == '0);
  assign has_work = i_ready_nonempty || i_fetch_nonempty || i_op_busy
                 || (i_wqe_reads != '0) || i_job_valid || i_read_busy || (i_payload_reads != '0)
                 || i_slots_used;
  assign wants_job = (i_read_state == READ_IDLE) && !i_job_valid;
  assign op_cache = i_op_busy && i_cache_wait;
  assign op_busy = i_op_busy && !op_cache;
  assign miss = (i_ctx_state == CTX_READ) || (i_ctx_state == CTX_FILL);
  assign wqe_tag = i_new_fetch_waits && (int'(i_wqe_reads) == WQE_READS);
  assign wqe_slot = i_new_fetch_waits && (i_wqe_new_free == '0);
  assign read_blocked = (i_read_state == READ_ISSUE)
                     && ((int'(i_payload_reads) == PAYLOAD_READS) || (17'(i_read_take) > i_commit_room));
  assign staging_full = i_wait_page || i_slot_wait;

  // First cause that holds, in the order of the table. A wait on the cache is
  // first counted as a hit and moved to the miss row when the cache handles a
  // miss (its own or another port's) before the wait ends.
  always_comb begin
    if (wants_job && op_busy) begin
      cause = C_SCHEDULER;
    end else if (wants_job && op_cache) begin
      cause = C_CACHE_HIT;
    end else if (wants_job && wqe_tag) begin
      cause = C_WQE_TAG;
    end else if (wants_job && wqe_slot) begin
      cause = C_WQE_SLOT;
    end else if (read_blocked) begin
      cause = C_PAYLOAD_READS;
    end else if (staging_full) begin
      cause = C_STAGING;
    end else if (i_payload_reads != '0) begin
      cause = C_PAYLOAD_IN_FLIGHT;
    end else if (wants_job && (i_wqe_reads != '0)) begin
      cause = C_WQE_IN_FLIGHT;
    end else if (wants_job) begin
      cause = C_NOTHING_TO_PICK;
    end else begin
      cause = C_OTHER;
    end
  end

  // Hit cycles of the wait in progress and whether a miss was seen in it
  longint wait_mac;
  longint wait_starved;
  bit wait_miss;

  always @(posedge i_clk) begin
    cycle++;
    if (enabled && i_rst_n && cycle >= from_cycle && (to_cycle < 0 || cycle < to_cycle)) begin
      counted++;
      if (mac_idle) begin
        idle++;
      end
      if (mac_idle && has_work) begin
        idle_work++;
        mac_count[cause]++;
        if (cause == C_CACHE_HIT) begin
          wait_mac++;
        end
      end
      if (wants_job && has_work) begin
        starved++;
        starved_count[cause]++;
        if (cause == C_CACHE_HIT) begin
          wait_starved++;
        end
      end
    end
    if (op_cache && miss) begin
      wait_miss = 1'b1;
    end
    if (!op_cache) begin
      if (wait_miss) begin
        mac_count[C_CACHE_HIT] -= wait_mac;
        mac_count[C_CACHE_MISS] += wait_mac;
        starved_count[C_CACHE_HIT] -= wait_starved;
        starved_count[C_CACHE_MISS] += wait_starved;
      end
      wait_mac = 0;
      wait_starved = 0;
      wait_miss = 1'b0;
    end
  end

  function automatic string cause_name(cause_e c);
    case (c)
      C_SCHEDULER: return "scheduler busy";
      C_CACHE_HIT: return "context access waiting, hit";
      C_CACHE_MISS: return "context access waiting, miss";
      C_WQE_TAG: return "no WQE fetch tag";
      C_WQE_SLOT: return "no new-data WQE slot";
      C_PAYLOAD_READS: return "payload reads or commit cap";
      C_STAGING: return "staging full";
      C_PAYLOAD_IN_FLIGHT: return "payload in flight (other)";
      C_WQE_IN_FLIGHT: return "WQE read in flight (other)";
      C_NOTHING_TO_PICK: return "no job to offer (other)";
      default: return "other";
    endcase
  endfunction

  function automatic string padded(string text);
    string result = text;
    while (result.len() < 30) begin
      result = {result, " "};
    end
    return result;
  endfunction

  function automatic string percent(longint part, longint whole);
    return (whole == 0) ? "-" : $sformatf("%0.1f%%", 100.0 * real'(part) / real'(whole));
  endfunction

  final begin
    if (enabled) begin
      $display("IDLE_CAUSES %m: %0d cycles counted, MAC port idle %0d, idle with work %0d, builder waiting for a job with work %0d",
               counted, idle, idle_work, starved);
      $display("IDLE_CAUSES %s %12s %8s %12s %8s", padded("cause"), "MAC idle", "share",
               "job wait", "share");
      for (int c = 0; c < int'(C_COUNT); c++) begin
        $display("IDLE_CAUSES %s %12d %8s %12d %8s", padded(cause_name(cause_e'(c))), mac_count[c],
                 percent(mac_count[c], idle_work), starved_count[c], percent(starved_count[c], starved));
      end
    end
  end

endmodule
