// Port registers, event counters, sticky errors and the route table.
module tsh_regs_port
  import tsh_pkg::*;
  import tsh_regs_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Firmware access
  input logic i_port_valid,
  input logic i_route_valid,
  input reg_req_t i_req,
  output logic o_rsp_valid,
  output reg_rsp_t o_rsp,

  // Status and events
  input cnt_vec_t i_cnt,
  input logic i_idle,
  input logic i_ctx_init_done,
  input logic i_modify_busy,
  input logic [STICKY_W-1:0] i_sticky_set,

  // Configuration
  output port_cfg_t o_cfg,
  output route_t [NUM_ROUTE-1:0] o_routes
);

  localparam int CNT_VALUE_W = 32;
  localparam int COUNTER_IDX_W = $clog2(NUM_CNT);

  port_cfg_t cfg_r;
  port_cfg_t cfg_nxt;
  logic [STICKY_W-1:0] sticky_r;
  logic [STICKY_W-1:0] sticky_clear;
  logic [NUM_CNT-1:0][CNT_VALUE_W-1:0] counter_r;
  logic [NUM_CNT-1:0] counter_clear;
  route_t [NUM_ROUTE-1:0] route_r;
  logic rsp_valid_r;
  reg_rsp_t rsp_r;
  reg_rsp_t port_rsp;
  reg_rsp_t route_rsp;

  logic [11:0] offset;
  logic counter_hit;
  logic [COUNTER_IDX_W-1:0] counter_idx;
  logic port_write;
  logic [ROUTE_W-1:0] route_entry;
  logic [2:0] route_word;
  logic route_write;
  logic [REG_DATA_W-1:0] wdata;

  assign offset = {i_req.addr[11:2], 2'b00};
  assign wdata = i_req.wdata;
  assign port_write = i_port_valid && i_req.write;
  assign counter_hit = (offset[11:7] == PORT_COUNTER_BASE[11:7])
                    && (offset[6:2] < COUNTER_IDX_W'(NUM_CNT));
  assign counter_idx = offset[6:2];
  assign route_entry = i_req.addr[8:5];
  assign route_word = i_req.addr[4:2];
  assign route_write = i_route_valid && i_req.write && (int'(route_word) < ROUTE_WORDS);

  // Port register writes
  always_comb begin
    cfg_nxt = cfg_r;
    sticky_clear = '0;
    counter_clear = '0;
    if (port_write) begin
      case (offset)
        PORT_CTRL: begin
          cfg_nxt.enable = wdata[0];
          cfg_nxt.quiesce = wdata[1];
          cfg_nxt.pace_200g = wdata[2];
        end
        PORT_SRC_MAC_LO: cfg_nxt.src_mac[31:0] = wdata;
        PORT_SRC_MAC_HI: cfg_nxt.src_mac[47:32] = wdata[15:0];
        PORT_SRC_IPV4: cfg_nxt.src_ipv4 = wdata;
        PORT_SRC_IPV6_0: cfg_nxt.src_ipv6[127:96] = wdata;
        PORT_SRC_IPV6_1: cfg_nxt.src_ipv6[95:64] = wdata;
        PORT_SRC_IPV6_2: cfg_nxt.src_ipv6[63:32] = wdata;
        PORT_SRC_IPV6_3: cfg_nxt.src_ipv6[31:0] = wdata;
        PORT_UDP_DPORT: cfg_nxt.udp_dport = wdata[15:0];
        PORT_VLAN: cfg_nxt.vlan_id = wdata[11:0];
        PORT_DSCP: cfg_nxt.dscp = wdata[5:0];
        PORT_DRR_QUANTUM: cfg_nxt.drr_quantum = (wdata[16:12] == '0) ? 17'd4096 : wdata[16:0];
        PORT_RTO_LEAD: cfg_nxt.rto_lead_ticks = wdata[15:0];
        PORT_RNR_DELAY: cfg_nxt.rnr_delay_ticks = wdata[15:0];
        PORT_ACK_COUNT: cfg_nxt.ack_count = wdata[3:0];
        PORT_ACK_TIMER: cfg_nxt.ack_timer_ticks = wdata[15:0];
        PORT_AIMD_DEC_SHIFT: cfg_nxt.aimd_dec_shift = wdata[3:0];
        PORT_AIMD_INC_STEP: cfg_nxt.aimd_inc_step = wdata[15:0];
        PORT_AIMD_DEC_INTERVAL: cfg_nxt.aimd_dec_interval = wdata[11:0];
        PORT_AIMD_INC_INTERVAL: cfg_nxt.aimd_inc_interval = wdata[11:0];
        PORT_RATE_MIN: cfg_nxt.rate_min = wdata[15:0];
        PORT_ERR_STICKY: sticky_clear = wdata[STICKY_W-1:0];
        default: begin
          if (counter_hit) begin
            counter_clear[counter_idx] = 1'b1;
          end
        end
      endcase
    end
  end

  // Port register reads and write responses
  always_comb begin
    port_rsp = '0;
    if (i_req.write) begin
      case (offset)
        PORT_ID, PORT_VERSION, PORT_CTRL, PORT_STATUS, PORT_SRC_MAC_LO, PORT_SRC_MAC_HI,
        PORT_SRC_IPV4, PORT_SRC_IPV6_0, PORT_SRC_IPV6_1, PORT_SRC_IPV6_2, PORT_SRC_IPV6_3,
        PORT_UDP_DPORT, PORT_VLAN, PORT_DSCP, PORT_DRR_QUANTUM, PORT_RTO_LEAD, PORT_RNR_DELAY,
        PORT_ACK_COUNT, PORT_ACK_TIMER, PORT_AIMD_DEC_SHIFT, PORT_AIMD_INC_STEP,
        PORT_AIMD_DEC_INTERVAL, PORT_AIMD_INC_INTERVAL, PORT_RATE_MIN, PORT_ERR_STICKY: begin
          port_rsp.err = 1'b0;
        end
        default: port_rsp.err = !counter_hit;
      endcase
    end else begin
      case (offset)
        PORT_ID: port_rsp.rdata = ID_VALUE;
        PORT_VERSION: port_rsp.rdata = VERSION_VALUE;
        PORT_CTRL: port_rsp.rdata = 32'({cfg_r.pace_200g, cfg_r.quiesce, cfg_r.enable});
        PORT_STATUS: port_rsp.rdata = 32'({i_ctx_init_done, i_modify_busy, i_idle && cfg_r.quiesce});
        PORT_SRC_MAC_LO: port_rsp.rdata = cfg_r.src_mac[31:0];
        PORT_SRC_MAC_HI: port_rsp.rdata = 32'(cfg_r.src_mac[47:32]);
        PORT_SRC_IPV4: port_rsp.rdata = cfg_r.src_ipv4;
        PORT_SRC_IPV6_0: port_rsp.rdata = cfg_r.src_ipv6[127:96];
        PORT_SRC_IPV6_1: port_rsp.rdata = cfg_r.src_ipv6[95:64];
        PORT_SRC_IPV6_2: port_rsp.rdata = cfg_r.src_ipv6[63:32];
        PORT_SRC_IPV6_3: port_rsp.rdata = cfg_r.src_ipv6[31:0];
        PORT_UDP_DPORT: port_rsp.rdata = 32'(cfg_r.udp_dport);
        PORT_VLAN: port_rsp.rdata = 32'(cfg_r.vlan_id);
        PORT_DSCP: port_rsp.rdata = 32'(cfg_r.dscp);
        PORT_DRR_QUANTUM: port_rsp.rdata = 32'(cfg_r.drr_quantum);
        PORT_RTO_LEAD: port_rsp.rdata = 32'(cfg_r.rto_lead_ticks);
        PORT_RNR_DELAY: port_rsp.rdata = 32'(cfg_r.rnr_delay_ticks);
        PORT_ACK_COUNT: port_rsp.rdata = 32'(cfg_r.ack_count);
        PORT_ACK_TIMER: port_rsp.rdata = 32'(cfg_r.ack_timer_ticks);
        PORT_AIMD_DEC_SHIFT: port_rsp.rdata = 32'(cfg_r.aimd_dec_shift);
        PORT_AIMD_INC_STEP: port_rsp.rdata = 32'(cfg_r.aimd_inc_step);
        PORT_AIMD_DEC_INTERVAL: port_rsp.rdata = 32'(cfg_r.aimd_dec_interval);
        PORT_AIMD_INC_INTERVAL: port_rsp.rdata = 32'(cfg_r.aimd_inc_interval);
        PORT_RATE_MIN: port_rsp.rdata = 32'(cfg_r.rate_min);
        PORT_ERR_STICKY: port_rsp.rdata = 32'(sticky_r);
        default: begin
          for (int n = 0; n < NUM_CNT; n++) begin
            if (counter_hit && (counter_idx == COUNTER_IDX_W'(n))) begin
              port_rsp.rdata = counter_r[n];
            end
          end
        end
      endcase
    end
  end

  // Route table reads; words 6 and 7 of an entry are not mapped
  always_comb begin
    route_rsp = '0;
    if (i_req.write) begin
      route_rsp.err = (int'(route_word) >= ROUTE_WORDS);
    end else begin
      case (route_word)
        3'd0: route_rsp.rdata = route_r[route_entry].mac[31:0];
        3'd1: route_rsp.rdata = 32'(route_r[route_entry].mac[47:32]);
        3'd2: route_rsp.rdata = route_r[route_entry].ip[127:96];
        3'd3: route_rsp.rdata = route_r[route_entry].ip[95:64];
        3'd4: route_rsp.rdata = route_r[route_entry].ip[63:32];
        3'd5: route_rsp.rdata = route_r[route_entry].ip[31:0];
        default: route_rsp.rdata = '0;
      endcase
    end
  end

  // Configuration, sticky bits and route table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= PORT_CFG_RESET;
      sticky_r <= '0;
      route_r <= '0;
    end else begin
      cfg_r <= cfg_nxt;
      sticky_r <= (sticky_r & ~sticky_clear) | i_sticky_set;
      if (route_write) begin
        case (route_word)
          3'd0: route_r[route_entry].mac[31:0] <= wdata;
          3'd1: route_r[route_entry].mac[47:32] <= wdata[15:0];
          3'd2: route_r[route_entry].ip[127:96] <= wdata;
          3'd3: route_r[route_entry].ip[95:64] <= wdata;
          3'd4: route_r[route_entry].ip[63:32] <= wdata;
          default: route_r[route_entry].ip[31:0] <= wdata;
        endcase
      end
    end
  end

  // Saturating counters; an event in the clearing cycle counts as one
  for (genvar n = 0; n < NUM_CNT; n++) begin : g_counter
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        counter_r[n] <= '0;
      end else if (counter_clear[n]) begin
        counter_r[n] <= CNT_VALUE_W'(i_cnt[n]);
      end else if (i_cnt[n] && (counter_r[n] != '1)) begin
        counter_r[n] <= counter_r[n] + 1'b1;
      end
    end
  end

  // Response, one cycle after the request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
    end else begin
      rsp_valid_r <= i_port_valid || i_route_valid;
    end
    if (i_port_valid) begin
      rsp_r <= port_rsp;
    end else if (i_route_valid) begin
      rsp_r <= route_rsp;
    end
  end

  assign o_rsp_valid = rsp_valid_r;
  assign o_rsp = rsp_valid_r ? rsp_r : '0;
  assign o_cfg = cfg_r;
  assign o_routes = route_r;

  // Assertions
  a_one_region : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_port_valid && i_route_valid));

  a_counter_saturates : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((counter_r[CNT_RX_FRAMES] == '1) && !counter_clear[CNT_RX_FRAMES])
      |=> (counter_r[CNT_RX_FRAMES] == '1));

endmodule
