// CRC-32 (IEEE 802.3, reflected) over a 512-bit beat a cycle. The bytes past
// i_keep are zeroed, so a short last beat is run as a full beat followed by
// zero bytes, and the output stages undo those zero bytes with the inverse of
// the one-byte step. All matrices are built by constant functions.
module tsh_crc32 (
  input  logic         i_clk,
  input  logic         i_rst_n,
  input  logic         i_valid,
  input  logic         i_first,
  input  logic         i_last,
  input  logic [511:0] i_data,
  input  logic [63:0]  i_keep,
  output logic         o_valid,
  output logic [31:0]  o_crc
);

  // Clock cycles from the i_last beat to o_valid
  localparam int CRC_LATENCY = 3;

  localparam int DATA_BITS = 512;
  localparam int LANES = DATA_BITS / 8;
  localparam int CRC_BITS = 32;
  localparam int CHUNKS = 8;
  localparam int CHUNK_BITS = DATA_BITS / CHUNKS;
  localparam int PAD_WIDTH = $clog2(LANES);
  localparam int PAD_FINE_WIDTH = 3;
  localparam int PAD_STEPS = 1 << PAD_FINE_WIDTH;
  localparam logic [CRC_BITS-1:0] POLY = 32'hEDB8_8320;
  localparam logic [CRC_BITS-1:0] INIT = 32'hFFFF_FFFF;
  localparam logic [CRC_BITS-1:0] FINAL_XOR = 32'hFFFF_FFFF;

  typedef logic [CRC_BITS-1:0] crc_t;
  typedef logic [CRC_BITS-1:0][DATA_BITS-1:0] data_matrix_t;
  typedef logic [CRC_BITS-1:0][CRC_BITS-1:0] state_matrix_t;
  typedef logic [PAD_STEPS-1:0][CRC_BITS-1:0][CRC_BITS-1:0] pad_matrix_t;
  typedef logic [PAD_WIDTH-1:0] pad_t;

  // Matrix construction
  function automatic crc_t step_zero(crc_t state);
    return state[0] ? ((state >> 1) ^ POLY) : (state >> 1);
  endfunction

  // Inverse of step_zero: the top bit tells whether the polynomial was added.
  function automatic crc_t step_back(crc_t state);
    return ((state[CRC_BITS-1] ? (state ^ POLY) : state) << 1) | crc_t'(state[CRC_BITS-1]);
  endfunction

  // Row o, bit i: data bit i reaches CRC bit o after the rest of the beat.
  function automatic data_matrix_t build_data_matrix();
    data_matrix_t matrix;
    crc_t         column;
    column = POLY;
    for (int bit_index = DATA_BITS - 1; bit_index >= 0; bit_index--) begin
      for (int row = 0; row < CRC_BITS; row++) begin
        matrix[row][bit_index] = column[row];
      end
      column = step_zero(column);
    end
    return matrix;
  endfunction

  function automatic state_matrix_t build_state_matrix();
    state_matrix_t matrix;
    crc_t          column;
    for (int state_bit = 0; state_bit < CRC_BITS; state_bit++) begin
      column = crc_t'(1) << state_bit;
      for (int step = 0; step < DATA_BITS; step++) begin
        column = step_zero(column);
      end
      for (int row = 0; row < CRC_BITS; row++) begin
        matrix[row][state_bit] = column[row];
      end
    end
    return matrix;
  endfunction

  // Entry k undoes k times BYTES_PER_STEP zero bytes.
  function automatic pad_matrix_t build_pad_matrix(int bytes_per_step);
    pad_matrix_t matrix;
    crc_t        column;
    for (int state_bit = 0; state_bit < CRC_BITS; state_bit++) begin
      column = crc_t'(1) << state_bit;
      for (int pad = 0; pad < PAD_STEPS; pad++) begin
        for (int row = 0; row < CRC_BITS; row++) begin
          matrix[pad][row][state_bit] = column[row];
        end
        for (int step = 0; step < 8 * bytes_per_step; step++) begin
          column = step_back(column);
        end
      end
    end
    return matrix;
  endfunction

  function automatic crc_t apply_state(state_matrix_t matrix, crc_t state);
    crc_t result;
    for (int row = 0; row < CRC_BITS; row++) begin
      result[row] = ^(matrix[row] & state);
    end
    return result;
  endfunction

  localparam data_matrix_t DATA_MATRIX = build_data_matrix();
  localparam state_matrix_t STATE_MATRIX = build_state_matrix();
  localparam pad_matrix_t PAD_FINE = build_pad_matrix(1);
  localparam pad_matrix_t PAD_COARSE = build_pad_matrix(PAD_STEPS);
  localparam crc_t INIT_ADVANCED = apply_state(STATE_MATRIX, INIT);

  // Stage 1: byte mask, chunk parities, pad length
  logic [DATA_BITS-1:0]          masked_data;
  logic [CHUNKS-1:0][CRC_BITS-1:0] chunk_nxt;
  pad_t                          pad_nxt;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      masked_data[8*lane+:8] = i_data[8*lane+:8] & {8{i_keep[lane]}};
    end

    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      for (int row = 0; row < CRC_BITS; row++) begin
        chunk_nxt[chunk][row] = ^(masked_data[CHUNK_BITS*chunk+:CHUNK_BITS]
                                  & DATA_MATRIX[row][CHUNK_BITS*chunk+:CHUNK_BITS]);
      end
    end

    // i_keep is contiguous from lane 0, so the pad is the count of top lanes off.
    pad_nxt = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_keep[lane]) begin
        pad_nxt = ~pad_t'(lane);
      end
    end
  end

  logic                            s1_valid_r;
  logic                            s1_first_r;
  logic                            s1_last_r;
  logic [CHUNKS-1:0][CRC_BITS-1:0] s1_chunk_r;
  pad_t                            s1_pad_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s1_first_r <= i_first;
      s1_last_r  <= i_last;
      s1_chunk_r <= chunk_nxt;
      s1_pad_r   <= i_last ? pad_nxt : '0;
    end
  end

  // Stage 2: running state and fine pad correction
  crc_t state_r;
  crc_t state_nxt;
  crc_t data_term;
  crc_t fine_nxt;
  logic [PAD_FINE_WIDTH-1:0] pad_fine;

  assign pad_fine = s1_pad_r[PAD_FINE_WIDTH-1:0];

  always_comb begin
    data_term = '0;
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      data_term = data_term ^ s1_chunk_r[chunk];
    end

    state_nxt = data_term ^ (s1_first_r ? INIT_ADVANCED : apply_state(STATE_MATRIX, state_r));
    fine_nxt  = apply_state(PAD_FINE[pad_fine], state_nxt);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= INIT;
    end else if (s1_valid_r) begin
      state_r <= state_nxt;
    end
  end

  logic                            s2_valid_r;
  crc_t                            s2_crc_r;
  logic [PAD_WIDTH-PAD_FINE_WIDTH-1:0] s2_pad_coarse_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r && s1_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r && s1_last_r) begin
      s2_crc_r        <= fine_nxt;
      s2_pad_coarse_r <= s1_pad_r[PAD_WIDTH-1:PAD_FINE_WIDTH];
    end
  end

  // Stage 3: coarse pad correction and final xor
  logic o_valid_r;
  crc_t o_crc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid_r <= 1'b0;
    end else begin
      o_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      o_crc_r <= apply_state(PAD_COARSE[s2_pad_coarse_r], s2_crc_r) ^ FINAL_XOR;
    end
  end

  assign o_valid = o_valid_r;
  assign o_crc   = o_crc_r;

`ifndef SYNTHESIS
  // Message framing seen at the input
  logic in_message_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_message_r <= 1'b0;
    end else if (i_valid) begin
      in_message_r <= !i_last;
    end
  end

  a_first_starts_message : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_valid && !in_message_r) |-> i_first);

  a_keep_contiguous : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> ((i_keep & (i_keep + 64'd1)) == '0) && (i_keep[0] == 1'b1));

  a_keep_full_unless_last : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_valid && !i_last) |-> (i_keep == '1));

  a_fixed_latency : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_valid && i_last) |-> ##CRC_LATENCY o_valid);

  a_no_spurious_valid : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> $past(i_valid && i_last, CRC_LATENCY));
`endif

endmodule
