// Bit slice of the LLR memory: one flop block per stage and path slot, with the registered
// PE read
//
// The slice holds SliceW bits of every LLR, and hnd_scl_llrmem sets the slices side by
// side. A read fetches, for every path, the two halves of one PE word of its stage block
// through the pointer from hnd_pathmem, or the channel words at the root, and registers
// them in front of the PEs. Writes always go to the writer's own block. A lone path reads
// and writes eight words of block 0 at once on borrowed PEs, and each path of a list of 2
// four words of its own block.
module hnd_scl_llrslice
  import hnd_pkg::*;
#(
    parameter bit AdaptiveList = 1'b0,
    parameter int unsigned SliceW = LlrW / 2,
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
    input logic [ PeLanes-1:0][SliceW-1:0] ch_a_i,
    input logic [ PeLanes-1:0][SliceW-1:0] ch_b_i,

    // A single path borrows every PE: eight words of block 0 (or of the channel) a read
    input logic                                        rd_lend_i,
    input logic [PeLanes-1:0][PeLanes-1:0][SliceW-1:0] ch_wide_a_i,
    input logic [PeLanes-1:0][PeLanes-1:0][SliceW-1:0] ch_wide_b_i,
    input logic                                        wr_lend_i,

    // A path of a list of 2 takes the PEs of four slots: four words of its own block
    input logic                                           rd_share_i,
    input logic                                           rd_fwd_b_i,
    input logic [ShareSlots-1:0][PeLanes-1:0][SliceW-1:0] ch_quad_a_i,
    input logic [ShareSlots-1:0][PeLanes-1:0][SliceW-1:0] ch_quad_b_i,
    input logic                                           wr_share_i,

    output logic [ListSize-1:0][PeLanes-1:0][SliceW-1:0] a_o,
    output logic [ListSize-1:0][PeLanes-1:0][SliceW-1:0] b_o,

    // PE result write into the own blocks of wr_mask_i
    input logic                                         wr_i,
    input logic [  StageW-1:0]                          wr_stage_i,
    input logic [   WordW-1:0]                          wr_word_i,
    input logic [ListSize-1:0]                          wr_mask_i,
    input logic [ListSize-1:0][PeLanes-1:0][SliceW-1:0] wr_llr_i,

    // Leaf LLR of every slot
    output logic [ListSize-1:0][SliceW-1:0] leaf_o
);

  `include "hnd_assert.svh"

  typedef logic [PeLanes-1:0][SliceW-1:0] pe_word_t;

  localparam int unsigned NumHalves = 2;
  localparam int unsigned HalfB = 1;
  localparam int unsigned WideLanes = PeLanes * PeLanes;
  localparam int unsigned QuadLanes = ShareSlots * PeLanes;
  localparam int unsigned ShareBlockW = $clog2(ShortListSize);
  localparam int unsigned FwdStages = $clog2(PeLanes) + 1;
  localparam int unsigned ShareFwdStages = $clog2(QuadLanes) + 1;

  // Place of lane 'lane' of word 'word' in a block or half of 'size' LLRs, for words of
  // 'lanes' LLRs. A word wider than the block wraps onto it.
  function automatic int unsigned word_lane(int unsigned word, int unsigned lanes,
                                            int unsigned lane, int unsigned size);
    return (lanes * word + lane) & (size - 1);
  endfunction

  function automatic int unsigned fit_lanes(int unsigned lanes, int unsigned size);
    return (size < lanes) ? size : lanes;
  endfunction

  // Both halves of the words of each stage: per block, lent from block 0, shared
  pe_word_t [NumStages-1:0][NumHalves-1:0][ListSize-1:0] plain_rd;
  pe_word_t [NumStages-1:0][NumHalves-1:0][PeLanes-1:0] wide_rd;
  pe_word_t [NumStages-1:0][NumHalves-1:0][ShortListSize-1:0][ShareSlots-1:0] quad_rd;

  for (genvar t = 0; t < NumStages; t++) begin : gen_stage
    localparam int unsigned Size = 1 << t;
    localparam int unsigned Half = Size / 2;
    localparam bit LendWrite = (Size >= WideLanes);
    localparam bit LendRead = (Half >= WideLanes);

    logic [ListSize-1:0][Size-1:0][SliceW-1:0] blk_q;

    // Writes
    // A lent write to a stage of fewer than 64 LLRs writes nothing. A shared write to a
    // stage of fewer than 32 LLRs takes only the lanes that fall inside the block.
    always_ff @(posedge clk_i) begin
      if (LendWrite && wr_i && wr_lend_i && (wr_stage_i == StageW'(t))) begin
        for (int lane = 0; lane < WideLanes; lane++) begin
          blk_q[0][word_lane(32'(wr_word_i), WideLanes, lane, Size)] <=
              wr_llr_i[lane/PeLanes][lane%PeLanes];
        end
      end else if (AdaptiveList && wr_i && wr_share_i && (wr_stage_i == StageW'(t))) begin
        for (int q = 0; q < ShortListSize; q++) begin
          if (wr_mask_i[q]) begin
            for (int lane = 0; lane < fit_lanes(QuadLanes, Size); lane++) begin
              blk_q[q][word_lane(32'(wr_word_i), QuadLanes, lane, Size)] <=
                  wr_llr_i[ShareSlots*q+lane/PeLanes][lane%PeLanes];
            end
          end
        end
      end else if (wr_i && !wr_lend_i && !wr_share_i && (wr_stage_i == StageW'(t))) begin
        for (int p = 0; p < ListSize; p++) begin
          if (wr_mask_i[p]) begin
            for (int lane = 0; lane < fit_lanes(PeLanes, Size); lane++) begin
              blk_q[p][word_lane(32'(wr_word_i), PeLanes, lane, Size)] <= wr_llr_i[p][lane];
            end
          end
        end
      end
    end

    // Operand reads; the leaf stage has no PE reads
    if (t == 0) begin : gen_leaf
      for (genvar p = 0; p < ListSize; p++) begin : gen_slot
        assign leaf_o[p] = blk_q[p][0];
      end
      assign plain_rd[t] = '0;
      assign wide_rd[t]  = '0;
      assign quad_rd[t]  = '0;
    end else begin : gen_node
      always_comb begin
        plain_rd[t] = '0;
        wide_rd[t]  = '0;
        quad_rd[t]  = '0;
        for (int h = 0; h < NumHalves; h++) begin
          for (int q = 0; q < ListSize; q++) begin
            for (int lane = 0; lane < fit_lanes(PeLanes, Half); lane++) begin
              plain_rd[t][h][q][lane] =
                  blk_q[q][Half*h+word_lane(32'(rd_word_i), PeLanes, lane, Half)];
            end
          end

          if (LendRead) begin
            for (int lane = 0; lane < WideLanes; lane++) begin
              wide_rd[t][h][lane/PeLanes][lane%PeLanes] =
                  blk_q[0][Half*h+word_lane(32'(rd_word_i), WideLanes, lane, Half)];
            end
          end

          if (AdaptiveList) begin
            for (int q = 0; q < ShortListSize; q++) begin
              for (int lane = 0; lane < fit_lanes(QuadLanes, Half); lane++) begin
                quad_rd[t][h][q][lane/PeLanes][lane%PeLanes] =
                    blk_q[q][Half*h+word_lane(32'(rd_word_i), QuadLanes, lane, Half)];
              end
            end
          end
        end
      end
    end
  end

  // Lane of its path's word that PE j of slot p computes, and the slot of a path lane
  function automatic int unsigned share_lane(int unsigned p, int unsigned j);
    return PeLanes * (p % ShareSlots) + j;
  endfunction

  function automatic int unsigned share_slot(int unsigned p, int unsigned lane);
    return ShareSlots * (p / ShareSlots) + lane / PeLanes;
  endfunction

  // Stage select
  pe_word_t [NumHalves-1:0][ListSize-1:0] plain_word;
  pe_word_t [NumHalves-1:0][PeLanes-1:0] wide_word;
  pe_word_t [NumHalves-1:0][ShortListSize-1:0][ShareSlots-1:0] quad_word;

  always_comb begin
    plain_word = '0;
    wide_word  = '0;
    quad_word  = '0;
    for (int t = 1; t < NumStages; t++) begin
      if (rd_stage_i == StageW'(t)) begin
        plain_word = plain_word | plain_rd[t];
        wide_word  = wide_word | wide_rd[t];
        quad_word  = quad_word | quad_rd[t];
      end
    end
  end

  // Channel words at the root
  pe_word_t [NumHalves-1:0] ch_word;
  pe_word_t [NumHalves-1:0][PeLanes-1:0] ch_wide;
  pe_word_t [NumHalves-1:0][ShareSlots-1:0] ch_quad;

  assign ch_word = {ch_b_i, ch_a_i};
  assign ch_wide = {ch_wide_b_i, ch_wide_a_i};
  assign ch_quad = {ch_quad_b_i, ch_quad_a_i};

  // Operand of each half and slot, from the block each path points at
  pe_word_t [NumHalves-1:0][ListSize-1:0] operand_d;

  always_comb begin
    for (int h = 0; h < NumHalves; h++) begin
      for (int p = 0; p < ListSize; p++) begin
        operand_d[h][p] = rd_root_i ? ch_word[h] : plain_word[h][rd_block_i[p]];

        // Borrowed PEs: slot p computes words 8c + p of the single path
        if (rd_lend_i) begin
          operand_d[h][p] = rd_root_i ? ch_wide[h][p] : wide_word[h][p];
        end

        // Shared PEs: slot 4s + k computes word 4w + k of the path in slot s
        if (AdaptiveList && rd_share_i) begin
          operand_d[h][p] = rd_root_i ? ch_quad[h][p%ShareSlots] :
              quad_word[h][rd_block_i[p/ShareSlots][ShareBlockW-1:0]][p%ShareSlots];
        end

        // The b half of a shared f below a two-word stage, written in this same cycle
        if (AdaptiveList && rd_fwd_b_i && h == HalfB) begin
          operand_d[h][p] = wr_llr_i[p];
        end

        // Forwarded block of a one-word node, written in this same cycle. Shared PEs pass
        // the upper half of the block on to the lower slots of the path.
        if (rd_fwd_i) begin
          operand_d[h][p] = '0;
          if (AdaptiveList && rd_share_i) begin
            for (int t = 1; t < ShareFwdStages; t++) begin
              if (rd_stage_i == StageW'(t)) begin
                for (int j = 0; j < PeLanes; j++) begin
                  if (share_lane(p, j) < (1 << (t - 1))) begin
                    operand_d[h][p][j] = wr_llr_i[share_slot(p, h*(1<<(t-1))+share_lane(p, j))]
                        [(h*(1<<(t-1))+share_lane(p, j))%PeLanes];
                  end
                end
              end
            end
          end else begin
            for (int t = 1; t < FwdStages; t++) begin
              if (rd_stage_i == StageW'(t)) begin
                for (int j = 0; j < (1 << (t - 1)); j++) begin
                  operand_d[h][p][j] = wr_llr_i[p][h*(1<<(t-1))+j];
                end
              end
            end
          end
        end
      end
    end
  end

  // Operand registers
  always_ff @(posedge clk_i) begin
    if (rd_i) begin
      a_o <= operand_d[0];
      b_o <= operand_d[HalfB];
    end
  end

  // Assertions
  localparam int unsigned WideStage = $clog2(WideLanes);

  // Words of a block of 2^stage LLRs, moved lanes at a time
  function automatic int unsigned block_words(logic [StageW-1:0] stage, int unsigned lanes);
    int unsigned size;
    size = 1 << stage;
    return (size > lanes) ? size / lanes : 1;
  endfunction

  function automatic int unsigned access_lanes(logic lend, logic share);
    return lend ? WideLanes : share ? QuadLanes : PeLanes;
  endfunction

  `HND_ASSERT(a_rd_stage,
              (rd_i && !rd_root_i) |-> (rd_stage_i != '0 && rd_stage_i < StageW'(NumStages)))
  `HND_ASSERT(a_wr_stage, wr_i |-> (wr_stage_i < StageW'(NumStages)))

  // The word inputs are masked to the stage, so an out-of-range word would alias silently
  `HND_ASSERT(a_rd_word, (rd_i && !rd_root_i && !rd_fwd_i) |-> (32'(rd_word_i) < block_words(
                         rd_stage_i - 1'b1, access_lanes(rd_lend_i, rd_share_i))))
  `HND_ASSERT(a_wr_word, wr_i |-> (32'(wr_word_i) < block_words(wr_stage_i, access_lanes(
                                                                wr_lend_i, wr_share_i))))

  // Lent accesses use block 0 alone and only where a half holds every lane of every PE. A
  // lent write below WideStage would write nothing.
  `HND_ASSERT(a_lend_rd_wide,
              (rd_i && rd_lend_i && !rd_root_i) |-> (rd_stage_i > StageW'(WideStage)))
  `HND_ASSERT(a_lend_wr_wide, (wr_i && wr_lend_i) |-> (wr_stage_i >= StageW'(WideStage)))
  `HND_ASSERT(a_lend_wr_single, (wr_i && wr_lend_i) |-> (wr_mask_i == ListSize'(1)))
  `HND_ASSERT(a_lend_rd_own, (rd_i && rd_lend_i && !rd_root_i) |-> (rd_block_i[0] == '0))

  // Shared accesses are those of the two paths of a list of 2, which own blocks 0 and 1
  `HND_ASSERT(a_share_pair, (rd_i && rd_share_i) |-> !rd_lend_i)
  `HND_ASSERT(
      a_share_wr_pair,
      (wr_i && wr_share_i) |-> (!wr_lend_i && wr_mask_i == ListSize'((1 << ShortListSize) - 1)))
  for (genvar q = 0; q < ShortListSize; q++) begin : gen_share_check
    `HND_ASSERT(
        a_share_rd_block,
        (rd_i && rd_share_i && !rd_root_i && !rd_fwd_i) |-> (32'(rd_block_i[q]) < ShortListSize))
  end

  // The b half comes forward only into the one-word f below a two-word shared stage
  logic fwd_b_place;
  logic fwd_stage_ok;

  assign fwd_b_place = rd_share_i && !rd_fwd_i && !rd_root_i && (rd_word_i == '0) &&
      (rd_stage_i == StageW'(ShareFwdStages));
  assign fwd_stage_ok = (rd_stage_i != '0) &&
      (rd_stage_i < StageW'(rd_share_i ? ShareFwdStages : FwdStages));

  `HND_ASSERT(a_fwd_b_shared, (rd_i && rd_fwd_b_i) |-> fwd_b_place)
  `HND_ASSERT(a_fwd_plain, (rd_i && rd_fwd_i) |-> (!rd_root_i && !rd_lend_i && rd_word_i == '0))
  `HND_ASSERT(a_fwd_stage, (rd_i && rd_fwd_i) |-> fwd_stage_ok)

endmodule
