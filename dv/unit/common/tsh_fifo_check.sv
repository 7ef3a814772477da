// Random traffic and a queue model for one tsh_fifo instance.
module tsh_fifo_check #(
  parameter int WIDTH = 8,
  parameter int DEPTH = 4,
  parameter int CYCLES = 20000
) (
  input  logic i_clk,
  input  logic i_rst_n,
  output int   o_errors,
  output int   o_checks,
  output logic o_done
);

  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);

  logic                   push_valid;
  logic                   push_ready;
  logic [WIDTH-1:0]       push_data;
  logic                   pop_valid;
  logic                   pop_ready;
  logic [WIDTH-1:0]       pop_data;
  logic [COUNT_WIDTH-1:0] count;

  tsh_fifo #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
  ) u_dut (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_push_valid(push_valid),
    .o_push_ready(push_ready),
    .i_push_data (push_data),
    .o_pop_valid (pop_valid),
    .i_pop_ready (pop_ready),
    .o_pop_data  (pop_data),
    .o_count     (count)
  );

  logic [WIDTH-1:0] model [$];
  int               cycle;
  int               push_percent;
  int               pop_percent;
  int               full_seen;
  int               full_push_pop;

  function automatic logic [WIDTH-1:0] random_data();
    logic [WIDTH-1:0] value;
    for (int i = 0; i < WIDTH; i += 32) begin
      value = (value << 32) | WIDTH'($urandom());
    end
    return value;
  endfunction

  initial begin
    o_errors      = 0;
    o_checks      = 0;
    o_done        = 1'b0;
    cycle         = 0;
    push_valid    = 1'b0;
    pop_ready     = 1'b0;
    push_data     = '0;
    push_percent  = 50;
    pop_percent   = 50;
    full_seen     = 0;
    full_push_pop = 0;
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      model.delete();
      push_valid <= 1'b0;
      pop_ready  <= 1'b0;
    end else begin
      // Compare against the model
      o_checks <= o_checks + 1;
      if (count !== COUNT_WIDTH'(model.size())) begin
        $error("fifo %0dx%0d: count %0d, expected %0d", DEPTH, WIDTH, count, model.size());
        o_errors <= o_errors + 1;
      end
      if (push_ready !== (model.size() < DEPTH)) begin
        $error("fifo %0dx%0d: push_ready %b with %0d entries", DEPTH, WIDTH, push_ready, model.size());
        o_errors <= o_errors + 1;
      end
      if (pop_valid !== (model.size() > 0)) begin
        $error("fifo %0dx%0d: pop_valid %b with %0d entries", DEPTH, WIDTH, pop_valid, model.size());
        o_errors <= o_errors + 1;
      end else if (pop_valid && (pop_data !== model[0])) begin
        $error("fifo %0dx%0d: head %h, expected %h", DEPTH, WIDTH, pop_data, model[0]);
        o_errors <= o_errors + 1;
      end

      if (model.size() == DEPTH) begin
        full_seen <= full_seen + 1;
        if (push_valid && pop_ready) begin
          full_push_pop <= full_push_pop + 1;
        end
      end

      // Update the model with this edge's transfers
      if (pop_valid && pop_ready && model.size() > 0) begin
        void'(model.pop_front());
      end
      if (push_valid && push_ready) begin
        model.push_back(push_data);
      end

      // Traffic mix changes every 256 cycles: filling, draining or balanced
      if (cycle % 256 == 0) begin
        case ($urandom_range(0, 3))
          0: begin push_percent <= 90; pop_percent <= 20; end
          1: begin push_percent <= 20; pop_percent <= 90; end
          2: begin push_percent <= 100; pop_percent <= 100; end
          default: begin push_percent <= 50; pop_percent <= 50; end
        endcase
      end

      push_valid <= ($urandom_range(0, 99) < push_percent);
      pop_ready  <= ($urandom_range(0, 99) < pop_percent);
      push_data  <= random_data();
      cycle      <= cycle + 1;
      if (cycle == CYCLES) begin
        o_done <= 1'b1;
        if (full_seen == 0 || full_push_pop == 0) begin
          $error("fifo %0dx%0d: the full case was never reached", DEPTH, WIDTH);
          o_errors <= o_errors + 1;
        end
      end
    end
  end

endmodule
