// Channel buffers of one engine, with the LLR magnitude sum of each load
module hnd_scl_chbuf
  import hnd_pkg::*;
#(
    localparam int unsigned PeLanes = ListSize,
    localparam int unsigned ShareSlots = ListSize / ShortListSize,
    localparam int unsigned ReadWords = NMax / PeLanes,
    localparam int unsigned ReadWordW = $clog2(ReadWords),
    localparam int unsigned SumW = $clog2(NMax * LlrMax + 1),
    localparam int unsigned LaneSumW = $clog2(Lanes * LlrMax + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Loads
    input logic      wr_valid_i,
    input chbuf_wr_t wr_i,

    // A buffer that becomes free restarts its sum
    input logic [ChBufs-1:0] clear_i,

    // Root reads, two words of PeLanes LLRs
    input  logic                           rd_buf_i,
    input  logic [ReadWordW-1:0]           rd_word_a_i,
    input  logic [ReadWordW-1:0]           rd_word_b_i,
    output logic [  PeLanes-1:0][LlrW-1:0] rd_a_o,
    output logic [  PeLanes-1:0][LlrW-1:0] rd_b_o,

    // Eight words from each read address, for a single path that borrows every PE
    output logic [PeLanes-1:0][PeLanes-1:0][LlrW-1:0] rd_wide_a_o,
    output logic [PeLanes-1:0][PeLanes-1:0][LlrW-1:0] rd_wide_b_o,

    // Four words from each read address, for a path of a list of 2
    output logic [ShareSlots-1:0][PeLanes-1:0][LlrW-1:0] rd_quad_a_o,
    output logic [ShareSlots-1:0][PeLanes-1:0][LlrW-1:0] rd_quad_b_o,

    output logic [ChBufs-1:0][SumW-1:0] sum_o
);

  `include "hnd_assert.svh"

  localparam int unsigned WordsPerWrite = Lanes / PeLanes;

  // Storage, in read words
  logic [ChBufs-1:0][ReadWords-1:0][PeLanes-1:0][LlrW-1:0] mem_q;

  always_ff @(posedge clk_i) begin
    if (wr_valid_i) begin
      for (int h = 0; h < WordsPerWrite; h++) begin
        for (int l = 0; l < PeLanes; l++) begin
          mem_q[wr_i.buffer][WordsPerWrite*wr_i.word+h][l] <= wr_i.llr[h*PeLanes+l];
        end
      end
    end
  end

  assign rd_a_o = mem_q[rd_buf_i][rd_word_a_i];
  assign rd_b_o = mem_q[rd_buf_i][rd_word_b_i];

  for (genvar k = 0; k < PeLanes; k++) begin : gen_wide
    assign rd_wide_a_o[k] = mem_q[rd_buf_i][{rd_word_a_i[ReadWordW-1:3], 3'(k)}];
    assign rd_wide_b_o[k] = mem_q[rd_buf_i][{rd_word_b_i[ReadWordW-1:3], 3'(k)}];
  end

  // The quad words come out of the wide ones. At N = 32 the second half starts at word 2,
  // so the offset inside the eight words is not always a multiple of four.
  for (genvar k = 0; k < ShareSlots; k++) begin : gen_quad
    assign rd_quad_a_o[k] = rd_wide_a_o[3'(rd_word_a_i[2:0]+3'(k))];
    assign rd_quad_b_o[k] = rd_wide_b_o[3'(rd_word_b_i[2:0]+3'(k))];
  end

  // Magnitude sum, one registered write behind the store
  logic                          sum_valid_q;
  logic                          sum_buf_q;
  logic [LaneSumW-1:0]           lane_sum_q;
  logic [LaneSumW-1:0]           lane_sum_d;
  logic [  ChBufs-1:0][SumW-1:0] sum_q;

  function automatic logic [LlrW-2:0] magnitude(logic [LlrW-1:0] llr);
    return llr[LlrW-1] ? (LlrW - 1)'(-llr) : llr[LlrW-2:0];
  endfunction

  always_comb begin
    lane_sum_d = '0;
    for (int l = 0; l < Lanes; l++) begin
      lane_sum_d = lane_sum_d + LaneSumW'(magnitude(wr_i.llr[l]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
      sum_buf_q   <= 1'b0;
      lane_sum_q  <= '0;
      sum_q       <= '0;
    end else begin
      sum_valid_q <= wr_valid_i && !clear_i[wr_i.buffer];
      sum_buf_q   <= wr_i.buffer;
      lane_sum_q  <= lane_sum_d;
      for (int b = 0; b < ChBufs; b++) begin
        if (clear_i[b]) begin
          sum_q[b] <= '0;
        end else if (sum_valid_q && (sum_buf_q == 1'(b))) begin
          sum_q[b] <= sum_q[b] + SumW'(lane_sum_q);
        end
      end
    end
  end

  assign sum_o = sum_q;

  // LLRs stay inside the symmetric range
  for (genvar l = 0; l < Lanes; l++) begin : gen_lane_check
    `HND_ASSERT(a_llr_range, wr_valid_i |-> (wr_i.llr[l] != {1'b1, {(LlrW - 1) {1'b0}}}))
  end
  `HND_ASSERT(a_known, !$isunknown({wr_valid_i, clear_i}))

endmodule
