// Flop FIFO with its head read straight from the flops and a synchronous flush
module hnd_fifo #(
    parameter  int unsigned Width  = 8,
    parameter  int unsigned Depth  = 2,
    parameter  int unsigned ResetW = 0,
    localparam int unsigned PtrW   = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountW = $clog2(Depth + 1),
    localparam int unsigned KeepW  = Width - ResetW
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             flush_i,
    input  logic             push_i,
    input  logic [Width-1:0] data_i,
    input  logic             pop_i,
    output logic [Width-1:0] head_o,
    output logic             empty_o,
    output logic             full_o
);

  `include "hnd_assert.svh"

  if ((Depth < 2) || ((Depth & (Depth - 1)) != 0)) begin : gen_bad_depth
    $error("hnd_fifo: depth must be a power of two of at least 2");
  end

  if (ResetW >= Width) begin : gen_bad_reset_width
    $error("hnd_fifo: at least one entry bit must be left without reset");
  end

  logic [KeepW-1:0] mem_q[Depth];
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;

  // Storage
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      mem_q[wr_ptr_q] <= data_i[KeepW-1:0];
    end
  end

  assign head_o[KeepW-1:0] = mem_q[rd_ptr_q];

  // The top ResetW bits of every entry are reset, so the head of an empty FIFO has
  // them at zero. A user that decodes them while empty then gives no X at gate level.
  if (ResetW > 0) begin : gen_reset_bits
    logic [Depth-1:0][ResetW-1:0] top_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        top_q <= '0;
      end else if (push_i) begin
        top_q[wr_ptr_q] <= data_i[Width-1-:ResetW];
      end
    end

    assign head_o[Width-1-:ResetW] = top_q[rd_ptr_q];
  end

  // Pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (flush_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop_i) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (push_i && !pop_i) begin
        count_q <= count_q + 1'b1;
      end else if (pop_i && !push_i) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  assign empty_o = (count_q == '0);
  assign full_o  = (count_q == CountW'(Depth));

  // Checks
  `HND_ASSERT(a_no_overflow, push_i |-> !full_o)
  `HND_ASSERT(a_flush_alone, flush_i |-> !(push_i || pop_i))
  `HND_ASSERT(a_no_underflow, pop_i |-> !empty_o)
  `HND_ASSERT(a_count_range, count_q <= CountW'(Depth))

endmodule
