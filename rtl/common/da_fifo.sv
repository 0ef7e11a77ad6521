// First-word-fall-through FIFO in flops.
module da_fifo #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned DEPTH = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       clear,
    input  logic                       in_valid,
    output logic                       in_ready,
    input  logic [          WIDTH-1:0] in_data,
    output logic                       out_valid,
    input  logic                       out_ready,
    output logic [          WIDTH-1:0] out_data,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $unsigned($clog2(DEPTH)) : 32'd1;
  localparam int unsigned COUNT_W = $unsigned($clog2(DEPTH + 1));

  typedef logic [PTR_W-1:0] ptr_t;

  logic [WIDTH-1:0] slots     [DEPTH];
  ptr_t             write_ptr;
  ptr_t             read_ptr;
  logic             push;
  logic             pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  function automatic ptr_t ptr_next(input ptr_t ptr);
    return (ptr == ptr_t'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // POINTERS AND COUNT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else if (clear) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      if (push) write_ptr <= ptr_next(write_ptr);
      if (pop) read_ptr <= ptr_next(read_ptr);
      if (push && !pop) begin
        count <= count + 1'b1;
      end else if (pop && !push) begin
        count <= count - 1'b1;
      end
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (push) slots[write_ptr] <= in_data;
  end

  // READ MUX
  // Pointer values from DEPTH up are never reached, but they read zero so that a
  // depth other than a power of two leaves no read past the end of the slots.
  always_comb begin
    out_data = '0;
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      out_data |= {WIDTH{read_ptr == ptr_t'(slot)}} & slots[slot];
    end
  end

  assign out_valid = count != '0;
  assign in_ready  = count != COUNT_W'(DEPTH);

endmodule
