// LLR memory of the list engine, in bit slices
//
// The memory only moves LLRs and never looks at their values, so we split every LLR
// across hnd_scl_llrslice instances that run side by side on the same controls. Each
// slice holds SliceW bits of every block, PE word and leaf, and is laid out alone.
module hnd_scl_llrmem
  import hnd_pkg::*;
#(
    parameter bit AdaptiveList = 1'b0,
    localparam int unsigned PeLanes = ListSize,
    localparam int unsigned ShareSlots = ListSize / ShortListSize,
    localparam int unsigned NumStages = NMaxLog,
    localparam int unsigned StageW = $clog2(NumStages + 1),
    localparam int unsigned WordW = $clog2(NMax / (2 * PeLanes)),
    localparam int unsigned BlockW = $clog2(ListSize)
) (
    input logic clk_i,
    input logic rst_ni,

    // PE operand read at stage rd_stage_i, word rd_word_i
    input logic                            rd_i,
    input logic                            rd_root_i,
    input logic                            rd_fwd_i,
    input logic [  StageW-1:0]             rd_stage_i,
    input logic [   WordW-1:0]             rd_word_i,
    input logic [ListSize-1:0][BlockW-1:0] rd_block_i,
    input logic [ PeLanes-1:0][  LlrW-1:0] ch_a_i,
    input logic [ PeLanes-1:0][  LlrW-1:0] ch_b_i,

    // A single path borrows every PE: eight words of block 0 (or of the channel) a read
    input logic                                      rd_lend_i,
    input logic [PeLanes-1:0][PeLanes-1:0][LlrW-1:0] ch_wide_a_i,
    input logic [PeLanes-1:0][PeLanes-1:0][LlrW-1:0] ch_wide_b_i,
    input logic                                      wr_lend_i,

    // A path of a list of 2 takes the PEs of four slots: four words of its own block
    input logic                                         rd_share_i,
    input logic                                         rd_fwd_b_i,
    input logic [ShareSlots-1:0][PeLanes-1:0][LlrW-1:0] ch_quad_a_i,
    input logic [ShareSlots-1:0][PeLanes-1:0][LlrW-1:0] ch_quad_b_i,
    input logic                                         wr_share_i,

    output logic [ListSize-1:0][PeLanes-1:0][LlrW-1:0] a_o,
    output logic [ListSize-1:0][PeLanes-1:0][LlrW-1:0] b_o,

    // PE result write into the own blocks of wr_mask_i
    input logic                                       wr_i,
    input logic [  StageW-1:0]                        wr_stage_i,
    input logic [   WordW-1:0]                        wr_word_i,
    input logic [ListSize-1:0]                        wr_mask_i,
    input logic [ListSize-1:0][PeLanes-1:0][LlrW-1:0] wr_llr_i,

    // Leaf LLR of every slot
    output logic [ListSize-1:0][LlrW-1:0] leaf_o
);

  localparam int unsigned SliceW = LlrW / 2;
  localparam int unsigned NumSlices = LlrW / SliceW;

  if (NumSlices * SliceW != LlrW) begin : gen_width_error
    $error("LlrW must be a whole number of slices");
  end

  for (genvar s = 0; s < NumSlices; s++) begin : gen_slice
    localparam int unsigned Low = SliceW * s;

    logic [   PeLanes-1:0][ SliceW-1:0]             ch_a;
    logic [   PeLanes-1:0][ SliceW-1:0]             ch_b;
    logic [   PeLanes-1:0][PeLanes-1:0][SliceW-1:0] ch_wide_a;
    logic [   PeLanes-1:0][PeLanes-1:0][SliceW-1:0] ch_wide_b;
    logic [ShareSlots-1:0][PeLanes-1:0][SliceW-1:0] ch_quad_a;
    logic [ShareSlots-1:0][PeLanes-1:0][SliceW-1:0] ch_quad_b;
    logic [  ListSize-1:0][PeLanes-1:0][SliceW-1:0] wr_llr;
    logic [  ListSize-1:0][PeLanes-1:0][SliceW-1:0] a;
    logic [  ListSize-1:0][PeLanes-1:0][SliceW-1:0] b;
    logic [  ListSize-1:0][ SliceW-1:0]             leaf;

    // Bits of this slice
    always_comb begin
      for (int j = 0; j < PeLanes; j++) begin
        ch_a[j] = ch_a_i[j][Low+:SliceW];
        ch_b[j] = ch_b_i[j][Low+:SliceW];
        for (int p = 0; p < PeLanes; p++) begin
          ch_wide_a[p][j] = ch_wide_a_i[p][j][Low+:SliceW];
          ch_wide_b[p][j] = ch_wide_b_i[p][j][Low+:SliceW];
        end
        for (int k = 0; k < ShareSlots; k++) begin
          ch_quad_a[k][j] = ch_quad_a_i[k][j][Low+:SliceW];
          ch_quad_b[k][j] = ch_quad_b_i[k][j][Low+:SliceW];
        end
        for (int p = 0; p < ListSize; p++) begin
          wr_llr[p][j] = wr_llr_i[p][j][Low+:SliceW];
        end
      end
    end

    hnd_scl_llrslice #(
        .AdaptiveList(AdaptiveList),
        .SliceW      (SliceW)
    ) u_slice (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .rd_i       (rd_i),
        .rd_root_i  (rd_root_i),
        .rd_fwd_i   (rd_fwd_i),
        .rd_stage_i (rd_stage_i),
        .rd_word_i  (rd_word_i),
        .rd_block_i (rd_block_i),
        .ch_a_i     (ch_a),
        .ch_b_i     (ch_b),
        .rd_lend_i  (rd_lend_i),
        .ch_wide_a_i(ch_wide_a),
        .ch_wide_b_i(ch_wide_b),
        .wr_lend_i  (wr_lend_i),
        .rd_share_i (rd_share_i),
        .rd_fwd_b_i (rd_fwd_b_i),
        .ch_quad_a_i(ch_quad_a),
        .ch_quad_b_i(ch_quad_b),
        .wr_share_i (wr_share_i),
        .a_o        (a),
        .b_o        (b),
        .wr_i       (wr_i),
        .wr_stage_i (wr_stage_i),
        .wr_word_i  (wr_word_i),
        .wr_mask_i  (wr_mask_i),
        .wr_llr_i   (wr_llr),
        .leaf_o     (leaf)
    );

    for (genvar p = 0; p < ListSize; p++) begin : gen_slot
      assign leaf_o[p][Low+:SliceW] = leaf[p];
      for (genvar j = 0; j < PeLanes; j++) begin : gen_lane
        assign a_o[p][j][Low+:SliceW] = a[p][j];
        assign b_o[p][j][Low+:SliceW] = b[p][j];
      end
    end
  end

endmodule
