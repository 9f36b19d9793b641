// Partial sums: the left-child codeword of every stage, per path slot
//
// Each decided node is folded straight into every stage whose left child holds it. A
// node of 2^s bits at position i adds its codeword bit j mod 2^s to bit j of stage t
// when the bits of j above s are a subset of i mod 2^t, and a stage restarts at the
// first node of a new left child. So a stage is complete as soon as its left child
// ends, and a fork copies the parent's sums in the same update. A single bit is the
// node with s = 0.
module hnd_scl_psum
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

    // Left-child sums for a g at stage rd_stage_i, word rd_word_i
    input  logic                             rd_i,
    input  logic                             rd_share_i,
    input  logic [  StageW-1:0]              rd_stage_i,
    input  logic [   WordW-1:0]              rd_word_i,
    output logic [ListSize-1:0][PeLanes-1:0] beta_o,

    // Node update; slot p continues from slot upd_src_i[p], and without upd_xor_i the
    // sums only follow the slots
    input logic                                 upd_i,
    input logic                                 upd_xor_i,
    input logic [ NMaxLog-1:0]                  upd_pos_i,
    input logic [  StageW-1:0]                  upd_stage_i,
    input logic [ListSize-1:0][     BlockW-1:0] upd_src_i,
    input logic [ListSize-1:0][FastNodeMax-1:0] upd_beta_i
);

  `include "hnd_assert.svh"

  localparam int unsigned QuadLanes = ShareSlots * PeLanes;

  logic [NumStages-1:0][ListSize-1:0][PeLanes-1:0] stage_beta;
  logic [NumStages-1:0][ListSize-1:0][PeLanes-1:0] quad_beta;

  for (genvar t = 0; t < NumStages; t++) begin : gen_stage
    localparam int unsigned Size = 1 << t;
    localparam int unsigned WordLanes = (Size < PeLanes) ? Size : PeLanes;
    localparam int unsigned Words = Size / WordLanes;
    localparam logic [NMaxLog-1:0] Mask = NMaxLog'(Size - 1);

    logic [ListSize-1:0][Size-1:0] ps_q;
    logic [ListSize-1:0][Size-1:0] ps_d;

    // Node position relative to this stage
    logic                          left;
    logic                          restart;
    logic [    Size-1:0]           rows;
    logic [ NMaxLog-1:0]           high;

    assign left    = upd_xor_i && !upd_pos_i[t] && (upd_stage_i <= StageW'(t));
    assign restart = left && ((upd_pos_i & Mask) == '0);
    assign high    = ~((NMaxLog'(1) << upd_stage_i) - NMaxLog'(1));

    always_comb begin
      for (int j = 0; j < Size; j++) begin
        rows[j] = ((NMaxLog'(j) & ~upd_pos_i & Mask & high) == '0) && left;
      end
      for (int p = 0; p < ListSize; p++) begin
        ps_d[p] = restart ? '0 : ps_q[upd_src_i[p]];
        for (int j = 0; j < Size; j++) begin
          ps_d[p][j] = ps_d[p][j] ^ (rows[j] && upd_beta_i[p][j%FastNodeMax]);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (upd_i) begin
        ps_q <= ps_d;
      end
    end

    // Read word
    logic [WordW-1:0] word;
    assign word = rd_word_i & WordW'(Words - 1);

    always_comb begin
      for (int p = 0; p < ListSize; p++) begin
        stage_beta[t][p] = '0;
        for (int j = 0; j < WordLanes; j++) begin
          stage_beta[t][p][j] = ps_q[p][WordLanes*word+j];
        end
      end
    end

    // Shared read: slot 4s + k takes word 4w + k of the path in slot s
    always_comb begin
      quad_beta[t] = '0;
      if (AdaptiveList) begin
        for (int p = 0; p < ListSize; p++) begin
          for (int j = 0; j < PeLanes; j++) begin
            if (PeLanes * (p % ShareSlots) + j < Size) begin
              quad_beta[t][p][j] =
                  ps_q[p/ShareSlots][(QuadLanes*32'(rd_word_i)+PeLanes*(p%ShareSlots)+j)&(Size-1)];
            end
          end
        end
      end
    end
  end

  // g at stage s reads the sums of stage s - 1
  logic [ListSize-1:0][PeLanes-1:0] beta_d;

  always_comb begin
    beta_d = '0;
    for (int t = 0; t < NumStages; t++) begin
      if (rd_stage_i == StageW'(t + 1)) begin
        beta_d = beta_d | ((AdaptiveList && rd_share_i) ? quad_beta[t] : stage_beta[t]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_i) begin
      beta_o <= beta_d;
    end
  end

  // Assertions
  localparam int unsigned LaneW = $clog2(FastNodeMax);

  logic [NMaxLog-1:0] node_low;
  logic [ListSize-1:0][FastNodeMax-1:0] beta_skew;

  assign node_low = (NMaxLog'(1) << upd_stage_i) - NMaxLog'(1);

  // Words of a block of 2^stage sums, lanes at a time
  function automatic int unsigned block_words(logic [StageW-1:0] stage, int unsigned lanes);
    int unsigned size;
    size = 1 << stage;
    return (size > lanes) ? size / lanes : 1;
  endfunction

  // Every stage takes lane j mod FastNodeMax, so a node must repeat its codeword over all lanes
  always_comb begin
    for (int p = 0; p < ListSize; p++) begin
      for (int j = 0; j < FastNodeMax; j++) begin
        beta_skew[p][j] = upd_beta_i[p][j] ^ upd_beta_i[p][LaneW'(j)&LaneW'(node_low)];
      end
    end
  end

  `HND_ASSERT(a_rd_stage, rd_i |-> (rd_stage_i != '0 && rd_stage_i <= StageW'(NumStages)))
  `HND_ASSERT(a_rd_word, rd_i |-> (32'(rd_word_i) < block_words(rd_stage_i - 1'b1,
                                                                rd_share_i ? QuadLanes : PeLanes)))
  `HND_ASSERT(a_upd_stage, (upd_i && upd_xor_i) |-> (upd_stage_i < StageW'(NumStages)))
  `HND_ASSERT(a_upd_aligned, (upd_i && upd_xor_i) |-> ((upd_pos_i & node_low) == '0))
  `HND_ASSERT(a_upd_beta_repeats, (upd_i && upd_xor_i) |-> (beta_skew == '0))

endmodule
