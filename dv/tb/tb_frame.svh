// One Ethernet frame as seen at a MAC interface, without FCS
class tb_frame;
  byte unsigned data[$];
  realtime t_start;
  realtime t_end;
  int engine;
  int dir;
  bit ecn_pin;
  bit tuser;
  bit corrupted;
  bit duplicate;

  function int len();
    return data.size();
  endfunction

  function bit [15:0] get16(int offset);
    if (offset + 1 >= data.size()) begin
      return 0;
    end
    return {data[offset], data[offset + 1]};
  endfunction

  function bit [31:0] get32(int offset);
    return {get16(offset), get16(offset + 2)};
  endfunction

  function bit ipv6();
    return get16(16) == 16'h86DD;
  endfunction

  function int priority_code();
    return data.size() > 14 ? int'(data[14][7:5]) : 0;
  endfunction

  function int udp_offset();
    return ipv6() ? 58 : 38;
  endfunction

  function int transport_offset();
    return udp_offset() + 8;
  endfunction

  function bit has_transport();
    return data.size() >= transport_offset() + TRANSPORT_HEADER_BYTES + 4;
  endfunction

  function bit [7:0] opcode();
    return has_transport() ? data[transport_offset()] : 8'hFF;
  endfunction

  function int path();
    return has_transport() ? int'(data[transport_offset() + 1][7:6]) : 0;
  endfunction

  function bit [15:0] udp_sport();
    return get16(udp_offset());
  endfunction

  function bit is_data();
    return opcode() <= OP_WRITE_ONLY_IMM;
  endfunction

  function bit is_ack_or_nak();
    return opcode() == OP_ACK || opcode() == OP_NAK;
  endfunction

  function int payload_len();
    return has_transport() ? int'(get16(transport_offset() + 2)) : 0;
  endfunction

  // Data and probe frames carry a 24-bit QP in bytes 5 to 7, ACK and NAK a 32-bit one in 4 to 7
  function int dest_qp();
    return has_transport() ? int'(get32(transport_offset() + 4) & 32'h00FF_FFFF) : -1;
  endfunction

  function bit [23:0] psn();
    return has_transport() ? get32(transport_offset() + 8) : 0;
  endfunction

  function bit [47:0] remote_addr();
    int offset = transport_offset() + 12;
    return {get16(offset + 2), get32(offset + 4)};
  endfunction

  function bit [31:0] rkey();
    return get32(transport_offset() + 20);
  endfunction

  function bit [31:0] message_len();
    return get32(transport_offset() + 24);
  endfunction

  function bit [31:0] immediate();
    return get32(transport_offset() + 28);
  endfunction

  function bit [23:0] ack_psn();
    return get32(transport_offset() + 8);
  endfunction

  function bit [23:0] ack_epsn();
    return get32(transport_offset() + 12);
  endfunction

  function bit ecn_echo();
    return has_transport() && data[transport_offset() + 1][5];
  endfunction

  function bit [7:0] syndrome();
    return data[transport_offset() + 20];
  endfunction

  function bit [31:0] crc_field();
    int last = data.size() - 1;
    return {data[last], data[last - 1], data[last - 2], data[last - 3]};
  endfunction

  function bit [31:0] crc_computed();
    bit [31:0] crc = 0;
    for (int i = transport_offset(); i < data.size() - 4; i++) begin
      crc = tsh_zlib_crc32_byte(crc, data[i]);
    end
    return crc;
  endfunction

  function bit crc_ok();
    return has_transport() && crc_computed() == crc_field();
  endfunction

  function bit [15:0] ipv4_checksum();
    bit [31:0] sum = 0;
    for (int i = 18; i < 38; i += 2) begin
      if (i != 28) begin
        sum += get16(i);
      end
    end
    while (sum[31:16] != 0) begin
      sum = sum[15:0] + sum[31:16];
    end
    return ~sum[15:0];
  endfunction

  function bit [1:0] ip_ecn();
    return ipv6() ? data[19][5:4] : data[19][1:0];
  endfunction

  // Marks the frame Congestion Experienced; the IPv4 checksum is redone
  function void set_ecn_ce();
    bit [15:0] checksum;
    if (ipv6()) begin
      data[19][5:4] = 2'b11;
    end else begin
      data[19][1:0] = 2'b11;
      checksum = ipv4_checksum();
      data[28] = checksum[15:8];
      data[29] = checksum[7:0];
    end
  endfunction

  // Wire-format checks of a frame that left an engine; returns the first fault or ""
  function string format_fault();
    int udp;
    int transport;
    int expected_len;
    int ip_len;
    if (data.size() < 82) begin
      return $sformatf("frame of %0d bytes is shorter than 82", data.size());
    end
    if (get16(12) != 16'h8100) begin
      return "no 802.1Q tag";
    end
    if (get16(16) != 16'h0800 && get16(16) != 16'h86DD) begin
      return $sformatf("EtherType 0x%04h", get16(16));
    end
    udp = udp_offset();
    transport = transport_offset();
    if (!ipv6()) begin
      if (data[18] != 8'h45 || data[19][1:0] != 2'b10 || get16(22) != 0 || get16(24) != 16'h4000 ||
          data[26] != 64 || data[27] != 17) begin
        return "IPv4 header fields";
      end
      if (get16(28) != ipv4_checksum()) begin
        return "IPv4 header checksum";
      end
      ip_len = get16(20);
      if (ip_len != data.size() - 18) begin
        return $sformatf("IPv4 total length %0d for a %0d-byte frame", ip_len, data.size());
      end
    end else begin
      if (data[18][7:4] != 6 || data[19][5:4] != 2'b10 || data[20] != 0 || data[21] != 0 ||
          data[19][3:0] != 0 || data[24] != 17 || data[25] != 64) begin
        return "IPv6 header fields";
      end
      ip_len = get16(22);
      if (ip_len != data.size() - 58) begin
        return $sformatf("IPv6 payload length %0d for a %0d-byte frame", ip_len, data.size());
      end
    end
    if (get16(udp + 4) != data.size() - udp) begin
      return "UDP length";
    end
    if (get16(udp + 6) != 0) begin
      return "UDP checksum is not 0";
    end
    if (data[transport + 1][3:0] != 1) begin
      return "transport version";
    end
    case (opcode())
      OP_WRITE_FIRST, OP_WRITE_MIDDLE, OP_WRITE_LAST, OP_WRITE_ONLY, OP_WRITE_LAST_IMM,
      OP_WRITE_ONLY_IMM: expected_len = 82 + payload_len();
      OP_ACK, OP_NAK: expected_len = 114;
      OP_PROBE: expected_len = 82;
      default: return $sformatf("opcode 0x%02h", opcode());
    endcase
    if (ipv6()) begin
      expected_len += 20;
    end
    if (data.size() != expected_len) begin
      return $sformatf("length %0d, expected %0d", data.size(), expected_len);
    end
    if (!crc_ok()) begin
      return $sformatf("transport CRC 0x%08h, expected 0x%08h", crc_field(), crc_computed());
    end
    return "";
  endfunction

  function tb_frame copy();
    tb_frame other = new();
    other.data = data;
    other.t_start = t_start;
    other.t_end = t_end;
    other.engine = engine;
    other.dir = dir;
    other.ecn_pin = ecn_pin;
    other.tuser = tuser;
    other.corrupted = corrupted;
    other.duplicate = duplicate;
    return other;
  endfunction

  function string describe();
    return $sformatf("%0d bytes op 0x%02h qp %0d psn %0d path %0d", data.size(), opcode(),
                     dest_qp(), psn(), path());
  endfunction
endclass
