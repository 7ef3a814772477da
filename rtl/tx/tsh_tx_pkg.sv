// Transmit builder types, sizes and header construction
package tsh_tx_pkg;

  import tsh_pkg::*;

  // Frame slots and staging
  localparam int SLOTS = 16;
  localparam int SLOT_IDX_W = 4;
  localparam int PAGES = STAGE_BYTES / 1024;
  localparam int PAGE_W = 4;
  localparam int LINE_W = 2 * DATA_W;
  localparam int STAGE_LINES = STAGE_BYTES / (LINE_W / 8);
  localparam int LINE_ADDR_W = 7;
  localparam int PKT_PAGES = MAX_MTU_BYTES / 1024;
  localparam int BEAT_BYTES = DATA_W / 8;
  localparam int BEAT_IDX_W = 7;
  localparam int PAY_LEN_W = 13;
  localparam int COMMIT_W = 17;
  localparam int TAG_CNT_W = 5;
  localparam int JOB_TAG_W = 5;
  localparam int JOB_LEN_W = 20;
  localparam int JOB_QUEUE_DEPTH = 14;
  localparam int JOB_CNT_W = 4;

  // Fixed header sizes in bytes
  localparam int L234_V4_BYTES = ETH_HDR_BYTES + IPV4_HDR_BYTES + UDP_HDR_BYTES;
  localparam int L234_V6_BYTES = ETH_HDR_BYTES + IPV6_HDR_BYTES + UDP_HDR_BYTES;
  localparam int HDR_V4_BYTES = L234_V4_BYTES + TH_BYTES;
  localparam int HDR_V6_BYTES = L234_V6_BYTES + TH_BYTES;

  typedef logic [31:0][7:0] th_bytes_t;
  typedef logic [2*BEAT_BYTES-1:0][7:0] hdr_bytes_t;
  typedef logic [BEAT_BYTES-1:0][7:0] beat_bytes_t;

  // One packet as cut by the segmenter
  typedef struct packed {
    logic [QP_W-1:0] qp;
    logic [SQ_IDX_W-1:0] sq_idx;
    logic retx;
    logic [JOB_TAG_W-1:0] job_tag;
    logic [2:0] prio;
    logic ipv6;
    logic [ROUTE_W-1:0] route;
    logic [15:0] sport;
    logic [PATH_W-1:0] path_idx;
    opcode_e opcode;
    logic [15:0] dest_qp;
    logic [PSN_W-1:0] psn;
    logic [63:0] remote_addr;
    logic [31:0] rkey;
    logic [LEN_W-1:0] msg_length;
    logic [31:0] imm;
    logic [PAY_LEN_W-1:0] len;
    logic [5:0] offset;
    logic shared;
  } pkt_desc_t;

  // Job as queued for the segmenter, payload length already known
  typedef struct packed {
    logic [QP_W-1:0] qp;
    logic [SQ_IDX_W-1:0] sq_idx;
    logic retx;
    logic probe;
    logic [2:0] prio;
    logic ipv6;
    logic [ROUTE_W-1:0] route;
    logic [15:0] sport;
    logic [PATH_W-1:0] path_idx;
    logic [15:0] dest_qp;
    logic [PSN_W-1:0] psn;
    logic [63:0] remote_addr;
    logic [31:0] rkey;
    logic [LEN_W-1:0] msg_length;
    logic [31:0] imm;
    logic wr_first;
    logic write_imm;
    mtu_e mtu;
    logic [5:0] offset;
    logic [JOB_LEN_W-1:0] bytes;
    logic ends_wr;
  } job_entry_t;

  typedef logic [PKT_PAGES-1:0][PAGE_W-1:0] page_list_t;

  // Packet filled into staging, reported once its CRC is known
  typedef struct packed {
    logic [SLOT_IDX_W-1:0] slot;
    logic err;
    page_list_t pages;
    logic [2:0] npages;
    logic [31:0] crc;
  } fill_done_t;

  // ACK or NAK entry waiting for the output
  typedef struct packed {
    ack_frame_t frame;
    logic [31:0] crc;
  } ack_entry_t;

  // Transport header of a data or probe packet, byte 0 first
  function automatic th_bytes_t data_th(input pkt_desc_t desc);
    th_bytes_t th;
    logic [7:0] flags;
    th = '0;
    flags = {desc.path_idx, 1'b0, 1'b0, TH_VERSION};
    th[0] = desc.opcode;
    th[1] = flags;
    th[2] = 8'(desc.len[PAY_LEN_W-1:8]);
    th[3] = desc.len[7:0];
    th[5] = 8'h00;
    th[6] = desc.dest_qp[15:8];
    th[7] = desc.dest_qp[7:0];
    th[9] = desc.psn[23:16];
    th[10] = desc.psn[15:8];
    th[11] = desc.psn[7:0];
    for (int i = 0; i < 8; i++) begin
      th[12+i] = desc.remote_addr[63-8*i-:8];
    end
    for (int i = 0; i < 4; i++) begin
      th[20+i] = desc.rkey[31-8*i-:8];
      th[24+i] = desc.msg_length[31-8*i-:8];
      th[28+i] = desc.imm[31-8*i-:8];
    end
    return th;
  endfunction

  // Transport header of an ACK or NAK, byte 0 first
  function automatic th_bytes_t ack_th(input ack_frame_t ack);
    th_bytes_t th;
    th = '0;
    th[0] = ack.opcode;
    th[1] = {ack.path_idx, ack.ecn_echo, 1'b0, TH_VERSION};
    th[6] = ack.dest_qp[15:8];
    th[7] = ack.dest_qp[7:0];
    th[9] = ack.ack_psn[23:16];
    th[10] = ack.ack_psn[15:8];
    th[11] = ack.ack_psn[7:0];
    th[13] = ack.epsn[23:16];
    th[14] = ack.epsn[15:8];
    th[15] = ack.epsn[7:0];
    th[18] = ack.credit_limit[15:8];
    th[19] = ack.credit_limit[7:0];
    th[20] = ack.syndrome;
    return th;
  endfunction

  // Ethernet, 802.1Q, IP and UDP headers followed by the transport header
  function automatic hdr_bytes_t build_header(
    input port_cfg_t cfg,
    input logic [47:0] dst_mac,
    input logic [127:0] dst_ip,
    input logic [2:0] prio,
    input logic ipv6,
    input logic [15:0] sport,
    input logic [15:0] udp_len,
    input logic [15:0] ip_csum,
    input th_bytes_t th
  );
    hdr_bytes_t h;
    logic [7:0] tos;
    logic [15:0] ip_len;
    h = '0;
    tos = {cfg.dscp, IP_ECN_ECT0};

    for (int i = 0; i < 6; i++) begin
      h[i] = dst_mac[47-8*i-:8];
      h[6+i] = cfg.src_mac[47-8*i-:8];
    end
    h[12] = ETH_TPID_VLAN[15:8];
    h[13] = ETH_TPID_VLAN[7:0];
    h[14] = {prio, 1'b0, cfg.vlan_id[11:8]};
    h[15] = cfg.vlan_id[7:0];

    if (!ipv6) begin
      ip_len = udp_len + 16'(IPV4_HDR_BYTES);
      h[16] = ETH_TYPE_IPV4[15:8];
      h[17] = ETH_TYPE_IPV4[7:0];
      h[18] = 8'h45;
      h[19] = tos;
      h[20] = ip_len[15:8];
      h[21] = ip_len[7:0];
      h[24] = 8'h40;
      h[26] = IP_TTL;
      h[27] = IP_PROTO_UDP;
      h[28] = ip_csum[15:8];
      h[29] = ip_csum[7:0];
      for (int i = 0; i < 4; i++) begin
        h[30+i] = cfg.src_ipv4[31-8*i-:8];
        h[34+i] = dst_ip[31-8*i-:8];
      end
      h[38] = sport[15:8];
      h[39] = sport[7:0];
      h[40] = cfg.udp_dport[15:8];
      h[41] = cfg.udp_dport[7:0];
      h[42] = udp_len[15:8];
      h[43] = udp_len[7:0];
      for (int i = 0; i < 32; i++) begin
        h[L234_V4_BYTES+i] = th[i];
      end
    end else begin
      h[16] = ETH_TYPE_IPV6[15:8];
      h[17] = ETH_TYPE_IPV6[7:0];
      h[18] = {4'h6, tos[7:4]};
      h[19] = {tos[3:0], 4'h0};
      h[22] = udp_len[15:8];
      h[23] = udp_len[7:0];
      h[24] = IP_PROTO_UDP;
      h[25] = IP_TTL;
      for (int i = 0; i < 16; i++) begin
        h[26+i] = cfg.src_ipv6[127-8*i-:8];
        h[42+i] = dst_ip[127-8*i-:8];
      end
      h[58] = sport[15:8];
      h[59] = sport[7:0];
      h[60] = cfg.udp_dport[15:8];
      h[61] = cfg.udp_dport[7:0];
      h[62] = udp_len[15:8];
      h[63] = udp_len[7:0];
      for (int i = 0; i < 32; i++) begin
        h[L234_V6_BYTES+i] = th[i];
      end
    end
    return h;
  endfunction

  // Lanes below the given lane count set
  function automatic logic [BEAT_BYTES-1:0] lanes_below(input logic [5:0] count);
    logic [BEAT_BYTES-1:0] mask;
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      mask[lane] = (6'(lane) < count);
    end
    return mask;
  endfunction

endpackage
