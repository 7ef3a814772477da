// Receive parser sizes, frame offsets and byte helpers
package tsh_rx_pkg;

  import tsh_pkg::*;

  localparam int BEAT_BYTES = DATA_W / 8;
  localparam int IDX_W = 7;
  localparam int LANE_CNT_W = 7;
  localparam int FRAME_ID_W = 4;
  localparam int LEN16_W = 16;
  localparam int EXP_LEN_W = 17;
  localparam int PAY_STAGES = 3;
  localparam int END_STAGES = 5;

  // Realignment shifts in bytes (transport header at 46 or 66, payload 32 later)
  localparam int TH_SHIFT_V4 = ETH_HDR_BYTES + IPV4_HDR_BYTES + UDP_HDR_BYTES;
  localparam int TH_SHIFT_V6 = ETH_HDR_BYTES + IPV6_HDR_BYTES + UDP_HDR_BYTES - BEAT_BYTES;
  localparam int PAY_SHIFT_V4 = TH_SHIFT_V4 + TH_BYTES - BEAT_BYTES;
  localparam int PAY_SHIFT_V6 = TH_SHIFT_V6 + TH_BYTES;
  localparam int TH_OFF_V4 = TH_SHIFT_V4;
  localparam int TH_OFF_V6 = TH_SHIFT_V6 + BEAT_BYTES;
  localparam int V4_FRAME_EXTRA = ETH_HDR_BYTES;
  localparam int V6_FRAME_EXTRA = ETH_HDR_BYTES + IPV6_HDR_BYTES;
  localparam int DATA_UDP_EXTRA = UDP_HDR_BYTES + TH_BYTES + CRC_BYTES;
  localparam int ACK_UDP_LEN = UDP_HDR_BYTES + TH_BYTES + ACK_BITMAP_BYTES + CRC_BYTES;

  // CRC-32 of a message followed by its own little-endian CRC
  localparam logic [31:0] CRC_RESIDUE = 32'h2144_DF1C;

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [TH_BYTES-1:0][7:0] th_t;

  // Descriptor line of the receive buffer: the descriptor, its payload lines
  // and the line of the next frame's descriptor
  typedef struct packed {
    logic [RXBUF_BEAT_W-1:0] next;
    idx_t                    need;
    rx_desc_t                desc;
  } desc_line_t;

  // What the verdict needs of a frame's last beat
  typedef struct packed {
    logic                  user;
    logic                  ecn;
    logic                  crc_sent;
    logic [LEN16_W-1:0]    length;
    logic [FRAME_ID_W-1:0] frame_id;
  } end_info_t;

  function automatic logic [DATA_W-1:0] realign(input logic [DATA_W-1:0] low, input logic [DATA_W-1:0] high,
                                                input logic ipv6, input logic payload);
    logic [2*DATA_W-1:0] wide;
    wide = {high, low};
    if (payload) begin
      return ipv6 ? wide[8*PAY_SHIFT_V6+:DATA_W] : wide[8*PAY_SHIFT_V4+:DATA_W];
    end
    return ipv6 ? wide[8*TH_SHIFT_V6+:DATA_W] : wide[8*TH_SHIFT_V4+:DATA_W];
  endfunction

  function automatic logic [KEEP_W-1:0] keep_of(input logic [LANE_CNT_W-1:0] count);
    logic [KEEP_W-1:0] keep;
    for (int lane = 0; lane < KEEP_W; lane++) begin
      keep[lane] = (LANE_CNT_W'(lane) < count);
    end
    return keep;
  endfunction

  function automatic logic [7:0] frame_byte(input logic [DATA_W-1:0] beat0, input logic [DATA_W-1:0] beat1,
                                            input int index);
    if (index < BEAT_BYTES) begin
      return beat0[8*index+:8];
    end
    return beat1[8*(index-BEAT_BYTES)+:8];
  endfunction

endpackage
