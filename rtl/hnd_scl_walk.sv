// Tree walk position and operand addressing of the decode controller
//
// We keep the walk's place in the tree (the first bit of the node, the stage, f or g and
// the PE word) and move it as the controller goes through its states. At the last word
// of a stage we choose whether the f below follows at once or after a drain cycle, which
// the controller then runs. The read address is registered once more for the PE writes.
// A lone path borrows every slot's PEs for stages of at least 64 LLRs a half, and in a
// list of 2 each of the two paths takes the PEs of four slots on every stage.
module hnd_scl_walk
  import hnd_pkg::*;
#(
    parameter bit FastNodes = 1'b0,
    parameter bit AdaptiveList = 1'b0,
    localparam int unsigned PeLanes = ListSize,
    localparam int unsigned ShareSlots = ListSize / ShortListSize,
    localparam int unsigned ShareStage = $clog2(2 * PeLanes * ShareSlots),
    localparam int unsigned StageW = $clog2(NMaxLog + 2),
    localparam int unsigned WordW = $clog2(NMax / (2 * PeLanes)),
    localparam int unsigned ChWordW8 = $clog2(NMax / PeLanes),
    localparam int unsigned ChainStage = $clog2(2 * PeLanes),
    localparam int unsigned LendStage = $clog2(2 * PeLanes * PeLanes)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    // Controller state
    input logic                 load_i,
    input logic  [         3:0] n_log_i,
    input logic  [    NMax-1:0] info_mask_i,
    input logic                 root_i,
    input logic                 op_i,
    input logic                 drain_i,
    input logic                 next_i,
    input logic  [  StageW-1:0] node_stage_i,
    input list_e                list_i,
    input logic  [ListSize-1:0] list_active_i,

    // Position
    output logic [        3:0] n_log_o,
    output logic [NMaxLog-1:0] leaf_o,
    output logic               info_o,
    output logic               last_word_o,
    output logic               node_below_o,
    output logic               last_node_o,
    output logic               op_drain_o,
    output logic               bottom_o,

    // Operand reads
    input  logic                rd_i,
    input  logic                rd_root_cap_i,
    output logic                rd_lend_o,
    output logic                rd_share_o,
    output logic                rd_root_o,
    output logic                rd_fwd_o,
    output logic                rd_fwd_b_o,
    output logic [  StageW-1:0] rd_stage_o,
    output logic [   WordW-1:0] rd_word_o,
    output logic [ChWordW8-1:0] ch_word_a_o,
    output logic [ChWordW8-1:0] ch_word_b_o,

    // PE results
    output logic              wr_o,
    output logic              wr_lend_o,
    output logic              wr_share_o,
    output logic [StageW-1:0] wr_stage_o,
    output logic [ WordW-1:0] wr_word_o,
    output logic              pe_g_o,
    output logic              node_cap_o,
    output logic              node_cap_root_o
);

  `include "hnd_assert.svh"

  logic [        3:0] n_log_q;
  logic [        3:0] n_log_d;
  logic [NMaxLog-1:0] leaf_q;
  logic [NMaxLog-1:0] leaf_d;
  logic [ StageW-1:0] stage_q;
  logic [ StageW-1:0] stage_d;
  logic               g_q;
  logic               g_d;
  logic [  WordW-1:0] word_q;
  logic [  WordW-1:0] word_d;
  logic               fwd_q;
  logic               fwd_d;
  logic               fwd_b_q;
  logic               fwd_b_d;
  logic               info_q;

  // Read pipeline
  logic               pipe_valid_q;
  logic               pipe_root_q;
  logic               pipe_lend_q;
  logic               pipe_share_q;
  logic               pipe_node_q;
  logic [ StageW-1:0] pipe_stage_q;
  logic [  WordW-1:0] pipe_word_q;
  logic               pipe_g_q;

  // Walk helpers
  logic [  NMaxLog:0] next_pos;
  logic [NMaxLog-1:0] next_leaf;
  logic [ StageW-1:0] next_g_stage;
  logic [  WordW-1:0] last_word;
  logic               lend;
  logic               share;
  logic [ StageW-1:0] word_stage;
  logic               chain_fwd;
  logic               chain_b;
  logic               chain;

  assign next_pos = {1'b0, leaf_q} + ((NMaxLog + 1)'(1) << node_stage_i);
  assign next_leaf = next_pos[NMaxLog-1:0];
  assign lend = FastNodes && (stage_q >= StageW'(LendStage)) && (list_active_i == ListSize'(1));

  // Both paths of a list of 2 live in slots 0 and 1
  assign share = AdaptiveList && FastNodes && (list_i == ListShort) &&
      (list_active_i == ListSize'((1 << ShortListSize) - 1));

  // Highest stage whose operands fit one PE word of the path
  assign word_stage = share ? StageW'(ShareStage) : StageW'(ChainStage);
  assign last_word = lend ? WordW'((1 << (stage_q - StageW'(LendStage))) - 1) :
      (stage_q >= word_stage) ? WordW'((1 << (stage_q - word_stage)) - 1) : '0;

  assign n_log_o = n_log_q;
  assign leaf_o = leaf_q;
  assign info_o = info_q;
  assign last_word_o = (word_q == last_word);
  assign node_below_o = (stage_q - StageW'(1) == node_stage_i);
  assign last_node_o = (next_pos == ((NMaxLog + 1)'(1) << n_log_q));
  assign bottom_o = (stage_q == StageW'(1));

  // A one-word stage feeds the next f straight from the PEs. With four or more words the
  // next f reads only words written at least a cycle ago. Both follow without a drain.
  assign chain_fwd = last_word_o && stage_q >= StageW'(2) && stage_q <= word_stage && !node_below_o;
  assign chain = last_word_o && stage_q >= word_stage + StageW'(2) && !node_below_o && !lend;

  // A shared stage of two words feeds the next f its b half straight from the PEs, while
  // the a half was written a cycle earlier and is read from the memory
  assign chain_b = last_word_o && share && stage_q == StageW'(ShareStage + 1) && !node_below_o;
  assign op_drain_o = last_word_o && !chain_fwd && !chain && !chain_b;

  // Stage of the g that leads to the next node
  always_comb begin
    next_g_stage = StageW'(1);
    for (int b = NMaxLog - 1; b >= 0; b--) begin
      if (next_leaf[b]) begin
        next_g_stage = StageW'(b + 1);
      end
    end
  end

  always_comb begin
    n_log_d = n_log_q;
    leaf_d  = leaf_q;
    stage_d = stage_q;
    g_d     = g_q;
    word_d  = word_q;
    fwd_d   = 1'b0;
    fwd_b_d = 1'b0;

    // First f of a decode from the root
    if (load_i) begin
      n_log_d = n_log_i;
      leaf_d  = '0;
      stage_d = StageW'(n_log_i);
      g_d     = 1'b0;
      word_d  = '0;
    end

    // Next word, or f one stage down
    if ((root_i || op_i) && !last_word_o) begin
      word_d = word_q + WordW'(1);
    end else if ((op_i && (chain_fwd || chain_b || chain)) || (drain_i && !bottom_o)) begin
      stage_d = stage_q - StageW'(1);
      g_d     = 1'b0;
      word_d  = '0;
      fwd_d   = op_i && chain_fwd;
      fwd_b_d = op_i && chain_b;
    end

    // The g that leads to the next node
    if (next_i && !last_node_o) begin
      leaf_d  = next_leaf;
      stage_d = next_g_stage;
      g_d     = 1'b1;
      word_d  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      n_log_q      <= 4'(NMinLog);
      leaf_q       <= '0;
      stage_q      <= '0;
      g_q          <= 1'b0;
      word_q       <= '0;
      fwd_q        <= 1'b0;
      fwd_b_q      <= 1'b0;
      pipe_valid_q <= 1'b0;
      pipe_root_q  <= 1'b0;
      pipe_lend_q  <= 1'b0;
      pipe_share_q <= 1'b0;
      pipe_node_q  <= 1'b0;
      pipe_stage_q <= '0;
      pipe_word_q  <= '0;
      pipe_g_q     <= 1'b0;
    end else begin
      n_log_q      <= n_log_d;
      leaf_q       <= leaf_d;
      stage_q      <= stage_d;
      g_q          <= g_d;
      word_q       <= word_d;
      fwd_q        <= fwd_d && !abort_i;
      fwd_b_q      <= fwd_b_d && !abort_i;
      pipe_valid_q <= rd_i;
      pipe_root_q  <= rd_root_cap_i;
      pipe_lend_q  <= lend && rd_i;
      pipe_share_q <= share && rd_i;
      pipe_node_q  <= rd_i && (rd_root_cap_i || node_below_o);
      pipe_stage_q <= stage_q;
      pipe_word_q  <= word_q;
      pipe_g_q     <= g_q;
    end
  end

  // The mask lookup is registered; a leaf is reached at least two cycles after its index
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_q <= 1'b0;
    end else begin
      info_q <= info_mask_i[leaf_q];
    end
  end

  // Operand reads and PE writes
  logic [ChWordW8-1:0] ch_word;

  always_comb begin
    ch_word = ChWordW8'(word_q);
    if (lend) begin
      ch_word = ChWordW8'({word_q, 3'b000});
    end else if (share) begin
      ch_word = ChWordW8'({word_q, 2'b00});
    end
  end

  assign rd_lend_o = lend;
  assign rd_share_o = share;
  assign rd_root_o = (stage_q == StageW'(n_log_q));
  assign rd_fwd_o = fwd_q;
  assign rd_fwd_b_o = fwd_b_q;
  assign rd_stage_o = stage_q;
  assign rd_word_o = word_q;
  assign ch_word_a_o = ch_word;
  assign ch_word_b_o = ChWordW8'(1 << (n_log_q - 4'd4)) + ch_word;
  assign wr_o = pipe_valid_q && !pipe_root_q && !abort_i;
  assign wr_lend_o = pipe_lend_q;
  assign wr_share_o = pipe_share_q;
  assign wr_stage_o = pipe_stage_q - StageW'(1);
  assign wr_word_o = pipe_word_q;
  assign pe_g_o = pipe_g_q;
  assign node_cap_o = pipe_node_q;
  assign node_cap_root_o = pipe_root_q;

  `HND_ASSERT(a_abort_no_write, abort_i |=> !(pipe_valid_q || pipe_root_q || pipe_node_q))
  `HND_ASSERT(a_fwd_one_word, fwd_q |-> ((stage_q < word_stage) && (word_q == '0) && !g_q))
  `HND_ASSERT(a_lend_or_share, !(lend && share))
  `HND_ASSERT(
      a_fwd_b_shared,
      fwd_b_q |-> (share && (stage_q == StageW'(ShareStage)) && (word_q == '0) && !g_q && !fwd_q))
  `HND_ASSERT(a_share_root_inside,
              (rd_i && share && rd_root_o) |-> ((32'(ch_word_b_o[2:0]) + ShareSlots) <= PeLanes))
  `HND_COVER(c_share_fwd, rd_i && share && fwd_q && (stage_q == StageW'(ShareStage - 1)))
  `HND_COVER(c_share_chain, op_i && share && chain)
  `HND_COVER(c_share_chain_b, op_i && chain_b)

endmodule
