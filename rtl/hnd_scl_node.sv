// Fast-node datapath: node LLR capture, penalty sums, reliability order and fork costs
//
// The walk's last f or g before a fast node writes the node's LLRs, and each path slot's
// hnd_scl_nodecap takes them from the PE outputs as they are written. Rate-0 and REP
// nodes only need the two penalty sums per path, accumulated one PE word a cycle. Rate-1
// and SPC nodes keep all 32 LLRs, hnd_scl_rank finds the eight least reliable of each
// path in two registered steps, and hnd_scl_fork and hnd_scl_beta then follow every
// slot's order and decisions through the forks. Here we keep the node's set-up, the
// capture banks and the choice of costs.
module hnd_scl_node
  import hnd_pkg::*;
#(
    parameter bit AdaptiveList = 1'b0,
    localparam int unsigned PeLanes = ListSize,
    localparam int unsigned ShareSlots = ListSize / ShortListSize,
    localparam int unsigned StageW = $clog2(NMaxLog + 2),
    localparam int unsigned WordW = $clog2(NMax / (2 * PeLanes)),
    localparam int unsigned CostW = $clog2(NMax / 2 * LlrMax + 1),
    localparam int unsigned PosW = $clog2(FastNodeMax),
    localparam int unsigned CountW = $clog2(FastNodeMax + 1),
    localparam int unsigned ForkW = $clog2(ListSize + 1)
) (
    input logic  clk_i,
    input logic  rst_ni,
    input logic  clear_i,
    input list_e list_i,

    // Node set-up when the walk heads for it
    input logic                     begin_i,
    input logic        [StageW-1:0] stage_i,
    input node_class_e              class_i,

    // LLR capture from the PE writes or, at the root, from the channel operands
    input logic                                       cap_i,
    input logic                                       cap_root_i,
    input logic                                       cap_lend_i,
    input logic                                       cap_share_i,
    input logic                                       cap_node_i,
    input logic [   WordW-1:0]                        cap_word_i,
    input logic [ListSize-1:0][PeLanes-1:0][LlrW-1:0] cap_llr_i,
    input logic [ListSize-1:0][PeLanes-1:0][LlrW-1:0] cap_a_i,
    input logic [ListSize-1:0][PeLanes-1:0][LlrW-1:0] cap_b_i,

    // Costs of the next decision, and of the Rate-0 node the walk has already left
    output logic                                           ready_o,
    output logic [   ForkW-1:0]                            forks_o,
    output logic [ListSize-1:0][CostW-1:0]                 cost0_o,
    output logic [ListSize-1:0][CostW-1:0]                 cost1_o,
    output logic [ListSize-1:0][      1:0][1:0][CostW-1:0] next_cost_o,
    input  logic                                           detach_i,
    output logic [ListSize-1:0][CostW-1:0]                 prev_cost0_o,

    // List placement, in its own cycle and registered
    input logic                           place_now_i,
    input logic [ListSize-1:0][SlotW-1:0] place_now_src_i,
    input logic [ListSize-1:0]            place_now_bit_i,
    input logic                           place_i,
    input logic [ListSize-1:0][SlotW-1:0] place_src_i,
    input logic [ListSize-1:0]            place_bit_i,

    // Decided node: codeword repeated to 32 bits, and the information bits in u order
    output logic [ListSize-1:0][FastNodeMax-1:0] beta_o,
    output logic [ListSize-1:0][FastNodeMax-1:0] info_o,
    output logic [  CountW-1:0]                  info_count_o
);

  `include "hnd_assert.svh"

  localparam int unsigned WordCountW = $clog2(NMax / PeLanes + 1);

  // Node set-up
  logic        [     StageW-1:0] stage_q;
  node_class_e                   class_q;
  logic        [ WordCountW-1:0] words_q;
  logic        [ WordCountW-1:0] words_need;
  logic        [FastNodeMax-1:0] lane_valid;
  logic                          sorted_node;

  assign words_need  = (stage_q <= StageW'(3)) ? WordCountW'(1) :
      WordCountW'(1) << (stage_q - StageW'(3));
  assign lane_valid  = (stage_q >= StageW'(PosW)) ? '1 :
      FastNodeMax'((64'd1 << (1 << stage_q[2:0])) - 1);
  assign sorted_node = (class_q == ClsRate1) || (class_q == ClsSpc);

  // Capture
  localparam int unsigned QuadLanes = ShareSlots * PeLanes;
  localparam int unsigned TakeLanes = AdaptiveList ? QuadLanes : PeLanes;

  logic                  take;
  logic                  cap_q;
  logic [ TakeLanes-1:0] cap_lanes_q;
  logic [WordCountW-1:0] share_words;

  assign take = cap_i && (cap_root_i || cap_node_i);

  // Every node accumulates into its own bank of sums, so a Rate-0 node whose last word
  // is still on its way keeps its sums while the walk has moved on to the next node
  logic bank_q;
  logic cap_bank_q;
  logic detach_bank_q;
  logic [1:0] lend_q;
  logic rd_bank_q;
  logic own;
  logic [TakeLanes-1:0] rd_lanes_q;

  // A write belongs to the node whose bank was current when its operands were read; the
  // last word of a Rate-0 node can arrive after the walk has moved on
  assign own = (rd_bank_q == bank_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q       <= '0;
      class_q       <= ClsFrozen;
      words_q       <= '0;
      cap_q         <= 1'b0;
      bank_q        <= 1'b0;
      cap_bank_q    <= 1'b0;
      rd_bank_q     <= 1'b0;
      detach_bank_q <= 1'b0;
      lend_q        <= '0;
    end else if (clear_i) begin
      words_q <= '0;
      cap_q   <= 1'b0;
    end else begin
      // A bank remembers whether its node was captured with borrowed PEs, since a Rate-0
      // pass can be launched long after the walk has left the node
      if (begin_i) begin
        lend_q[!bank_q] <= 1'b0;
      end
      if (take && cap_lend_i) begin
        lend_q[rd_bank_q] <= 1'b1;
      end
      if (begin_i) begin
        stage_q <= stage_i;
        class_q <= class_i;
        words_q <= '0;
        bank_q  <= !bank_q;
      end else if (take && own) begin
        words_q <= words_q + (cap_lend_i ? WordCountW'(PeLanes) : cap_share_i ? share_words :
            cap_root_i ? WordCountW'(2) : WordCountW'(1));
      end
      cap_q      <= take && !cap_root_i;
      cap_bank_q <= rd_bank_q;
      rd_bank_q  <= bank_q;
      if (detach_i) begin
        detach_bank_q <= bank_q;
      end
    end
  end

  // A shared write holds four words, or the whole node when it is smaller
  assign share_words = (words_need < WordCountW'(ShareSlots)) ? words_need :
      WordCountW'(ShareSlots);

  always_ff @(posedge clk_i) begin
    rd_lanes_q <= lane_valid[TakeLanes-1:0];
    if (take) begin
      cap_lanes_q <= cap_share_i ? rd_lanes_q : TakeLanes'(rd_lanes_q[PeLanes-1:0]);
    end
  end

  // Node LLRs and penalty sums of every slot
  logic [ListSize-1:0][FastNodeMax-1:0][ LlrW-1:0] alpha;
  logic [ListSize-1:0][FastNodeMax-1:0]            hard;
  logic [ListSize-1:0][            1:0][CostW-1:0] path_sum0;
  logic [ListSize-1:0][            1:0][CostW-1:0] path_sum1;
  logic [         1:0][   ListSize-1:0][CostW-1:0] sum0;
  logic [         1:0][   ListSize-1:0][CostW-1:0] sum1;

  for (genvar s = 0; s < ListSize; s++) begin : gen_cap
    // The slots of a list of 2 also take the words of their shared PEs
    localparam int unsigned CapLanes = (AdaptiveList && s < ShortListSize) ? QuadLanes : PeLanes;

    logic [CapLanes-1:0][LlrW-1:0] cap_llr;

    if (CapLanes > PeLanes) begin : gen_quad
      assign cap_llr = cap_share_i ? cap_llr_i[ShareSlots*s+:ShareSlots] :
          (CapLanes * LlrW)'(cap_llr_i[s]);
    end else begin : gen_word
      assign cap_llr = cap_llr_i[s];
    end

    hnd_scl_nodecap #(
        .CapLanes(CapLanes)
    ) u_cap (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .take_i      (take),
        .write_i     (take && own),
        .root_i      (cap_root_i),
        .share_i     (cap_share_i),
        .word_i      (cap_word_i),
        .llr_i       (cap_llr),
        .a_i         (cap_a_i[s]),
        .b_i         (cap_b_i[s]),
        .add_i       (cap_q),
        .add_bank_i  (cap_bank_q),
        .add_lanes_i (cap_lanes_q[CapLanes-1:0]),
        .clear_i     (begin_i),
        .clear_bank_i(!bank_q),
        .valid_i     (lane_valid),
        .alpha_o     (alpha[s]),
        .hard_o      (hard[s]),
        .sum0_o      (path_sum0[s]),
        .sum1_o      (path_sum1[s])
    );

    for (genvar b = 0; b < 2; b++) begin : gen_bank
      assign sum0[b][s] = path_sum0[s][b];
      assign sum1[b][s] = path_sum1[s][b];
    end
  end

  // Reliability order, in the first two cycles after the last word
  logic       all_in;
  logic [1:0] phase_q;
  logic       rank_en;

  assign all_in  = (words_q == words_need);
  assign rank_en = (phase_q == 2'd0) && sorted_node && all_in;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else if (clear_i || begin_i) begin
      phase_q <= '0;
    end else if (sorted_node && all_in && (phase_q != 2'd2)) begin
      phase_q <= phase_q + 2'd1;
    end
  end

  fast_entry_t [ListSize-1:0][ListSize-1:0] order_d;

  for (genvar s = 0; s < ListSize; s++) begin : gen_rank
    hnd_scl_rank u_rank (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .step_i (rank_en),
        .valid_i(lane_valid),
        .llr_i  (alpha[s]),
        .order_o(order_d[s])
    );
  end

  // Decisions, order and fork costs of every slot
  logic [ListSize-1:0][       PosW-1:0] lead_pos;
  logic [ListSize-1:0]                  parity;
  logic [ListSize-1:0][FastNodeMax-1:0] slot_beta;
  logic [ListSize-1:0][       PosW-1:0] fork_pos;
  logic [ListSize-1:0][       PosW-1:0] first_pos;
  logic [ListSize-1:0][      CostW-1:0] fork_cost0;
  logic [ListSize-1:0][      CostW-1:0] fork_cost1;

  for (genvar s = 0; s < ListSize; s++) begin : gen_lead
    assign lead_pos[s] = order_d[s][0].pos;
  end

  hnd_scl_beta u_beta (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .step_i         (rank_en),
      .load_i         (phase_q == 2'd1),
      .stage_i        (stage_q),
      .class_i        (class_q),
      .valid_i        (lane_valid),
      .hard_i         (hard),
      .lead_pos_i     (lead_pos),
      .fork_pos_i     (fork_pos),
      .first_pos_i    (first_pos),
      .place_now_i    (place_now_i),
      .place_now_src_i(place_now_src_i),
      .place_now_bit_i(place_now_bit_i),
      .place_i        (place_i),
      .place_src_i    (place_src_i),
      .place_bit_i    (place_bit_i),
      .parity_o       (parity),
      .slot_beta_o    (slot_beta),
      .beta_o         (beta_o),
      .info_o         (info_o)
  );

  hnd_scl_fork u_fork (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .begin_i        (begin_i),
      .list_i         (list_i),
      .load_i         (phase_q == 2'd1),
      .stage_i        (stage_q),
      .class_i        (class_q),
      .order_i        (order_d),
      .parity_i       (parity),
      .beta_i         (slot_beta),
      .place_now_i    (place_now_i),
      .place_now_src_i(place_now_src_i),
      .place_now_bit_i(place_now_bit_i),
      .place_i        (place_i),
      .place_src_i    (place_src_i),
      .fork_pos_o     (fork_pos),
      .first_pos_o    (first_pos),
      .forks_o        (forks_o),
      .cost0_o        (fork_cost0),
      .cost1_o        (fork_cost1),
      .next_cost_o    (next_cost_o)
  );

  // A Rate-0 node captured with borrowed PEs has its one path's sum spread over the slots
  logic [CostW-1:0] lend_total_q;

  always_ff @(posedge clk_i) begin
    logic [CostW-1:0] total;
    total = '0;
    for (int p = 0; p < ListSize; p++) begin
      total = total + sum0[detach_bank_q][p];
    end
    lend_total_q <= total;
  end

  always_comb begin
    prev_cost0_o = sum0[detach_bank_q];
    if (lend_q[detach_bank_q]) begin
      prev_cost0_o[0] = lend_total_q;
    end
  end

  assign info_count_o = CountW'(1 << stage_q) - CountW'(class_q == ClsSpc);

  always_comb begin
    ready_o = 1'b0;
    cost0_o = fork_cost0;
    cost1_o = fork_cost1;
    if (!sorted_node) begin
      ready_o = all_in && !cap_q;
      cost0_o = sum0[bank_q];
      cost1_o = sum1[bank_q];
    end else begin
      ready_o = (phase_q == 2'd2);
    end
  end

  `HND_ASSERT(a_bank_free, begin_i |-> !(cap_q && (cap_bank_q != bank_q)))
  `HND_ASSERT(a_lend_rate0, (take && own && cap_lend_i) |-> (class_q == ClsRate0))
  `HND_ASSERT(a_share_not_lend, take |-> !(cap_lend_i && cap_share_i))
  `HND_ASSERT(a_root_small, (cap_i && cap_root_i) |-> (stage_q == StageW'($clog2(FastNodeMax))))
  `HND_ASSERT(a_capture_count, (take && own) |-> (words_q < words_need))
  `HND_ASSERT(a_late_word_rate0, (take && !own) |-> (detach_bank_q == rd_bank_q))
  `HND_ASSERT(a_sorted_small, (sorted_node && all_in) |-> (stage_q <= StageW'($clog2(FastNodeMax))))
  `HND_ASSERT(a_known, !$isunknown({clear_i, begin_i, cap_i, place_i, place_now_i, phase_q}))

endmodule
