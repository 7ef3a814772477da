// Builds well-formed frames from the wire format, for BFM self-checks and models
class tb_frame_builder;
  bit [47:0] dst_mac = 48'h02_00_00_00_00_0B;
  bit [47:0] src_mac = 48'h02_00_00_00_00_0A;
  bit [31:0] src_ipv4 = 32'h0A00_0101;
  bit [31:0] dst_ipv4 = 32'h0A00_0102;
  bit [127:0] src_ipv6 = 128'hFD00_0000_0000_0000_0000_0000_0001_0001;
  bit [127:0] dst_ipv6 = 128'hFD00_0000_0000_0000_0000_0000_0001_0002;
  bit [15:0] udp_dport = 16'h4C54;
  bit [11:0] vlan;
  bit [5:0] dscp;

  byte unsigned work[$];

  function void put8(bit [7:0] value);
    work.push_back(value);
  endfunction

  function void put16(bit [15:0] value);
    work.push_back(value[15:8]);
    work.push_back(value[7:0]);
  endfunction

  function void put32(bit [31:0] value);
    put16(value[31:16]);
    put16(value[15:0]);
  endfunction

  // A data packet; payload bytes come from the seed
  function tb_frame data_packet(bit ipv6, int prio, bit [15:0] sport, bit [7:0] opcode, int path,
                                int qp, bit [23:0] psn, bit [47:0] remote, bit [31:0] rkey,
                                bit [31:0] message_len, bit [31:0] imm, int payload_len,
                                bit [63:0] seed);
    tb_frame built = new();
    tb_rng payload_rng = new(seed);
    byte unsigned transport[$];
    bit [31:0] crc = 0;
    work.delete();
    put8(opcode);
    put8({2'(path), 2'b00, 4'd1});
    put16(16'(payload_len));
    put32(32'(qp & 24'hFF_FFFF));
    put32(32'(psn));
    put32({16'h0, remote[47:32]});
    put32(remote[31:0]);
    put32(rkey);
    put32(message_len);
    put32(imm);
    for (int i = 0; i < payload_len; i++) begin
      bit [31:0] word = payload_rng.next();
      put8(word[7:0]);
    end
    foreach (work[i]) begin
      crc = tsh_zlib_crc32_byte(crc, work[i]);
    end
    for (int i = 0; i < 4; i++) begin
      put8(crc[i*8+:8]);
    end
    transport = work;
    work.delete();
    headers(built, ipv6, prio, sport, transport.size());
    foreach (transport[i]) begin
      put8(transport[i]);
    end
    built.data = work;
    return built;
  endfunction

  // Ethernet, 802.1Q, IP and UDP in front of a transport of the given length
  function void headers(tb_frame built, bit ipv6, int prio, bit [15:0] sport, int transport_len);
    int udp_len = transport_len + 8;
    put16(dst_mac[47:32]);
    put32(dst_mac[31:0]);
    put16(src_mac[47:32]);
    put32(src_mac[31:0]);
    put16(16'h8100);
    put16({3'(prio), 1'b0, vlan});
    if (!ipv6) begin
      bit [15:0] checksum;
      put16(16'h0800);
      put8(8'h45);
      put8({dscp, 2'b10});
      put16(16'(udp_len + 20));
      put16(16'h0000);
      put16(16'h4000);
      put8(8'd64);
      put8(8'd17);
      put16(16'h0000);
      put32(src_ipv4);
      put32(dst_ipv4);
      built.data = work;
      checksum = built.ipv4_checksum();
      work[28] = checksum[15:8];
      work[29] = checksum[7:0];
    end else begin
      put16(16'h86DD);
      put32({4'd6, dscp, 2'b10, 20'h0});
      put16(16'(udp_len));
      put8(8'd17);
      put8(8'd64);
      for (int word = 3; word >= 0; word--) begin
        put32(src_ipv6[word*32+:32]);
      end
      for (int word = 3; word >= 0; word--) begin
        put32(dst_ipv6[word*32+:32]);
      end
    end
    put16(sport);
    put16(udp_dport);
    put16(16'(udp_len));
    put16(16'h0000);
  endfunction
endclass
