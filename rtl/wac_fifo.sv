// Small first-in first-out queue in flops.
module wac_fifo #(
    parameter int unsigned Depth  = 4,
    parameter type         data_t = logic
) (
    input  logic  clk_i,
    // The assertions sample rst_ni as well, which Verilator reports as a
    // synchronous use of an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic  push_i,
    input  data_t data_i,
    input  logic  pop_i,
    output data_t data_o,
    output logic  empty_o,
    output logic  full_o
);

  `include "wac_assert.svh"

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountW = $clog2(Depth + 1);

  data_t [ Depth-1:0] mem_q;
  logic  [  PtrW-1:0] read_ptr_q;
  logic  [  PtrW-1:0] write_ptr_q;
  logic  [CountW-1:0] count_q;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else begin
      if (push_i) begin
        write_ptr_q <= next_ptr(write_ptr_q);
      end
      if (pop_i) begin
        read_ptr_q <= next_ptr(read_ptr_q);
      end
      count_q <= count_q + CountW'(push_i) - CountW'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      mem_q[write_ptr_q] <= data_i;
    end
  end

  assign data_o  = mem_q[read_ptr_q];
  assign empty_o = (count_q == '0);
  assign full_o  = (count_q == CountW'(Depth));

  `WAC_ASSERT_NEVER(Overflow, push_i && full_o)
  `WAC_ASSERT_NEVER(Underflow, pop_i && empty_o)
  `WAC_ASSERT_KNOWN(ControlKnown, {push_i, pop_i})

endmodule
