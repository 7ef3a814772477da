// Simulation model of the PDK's 64 x 22 one-port macro. Read data after a
// write is undefined in the macro and is driven to X here to catch misuse.
module fakeram_64x22 (
  input  logic           clk,
  input  logic           ce_in,
  input  logic           we_in,
  input  logic [5:0]     addr_in,
  input  logic [21:0]   wd_in,
  output logic [21:0]   rd_out
);

  logic [21:0] mem [64];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out       <= 'x;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
