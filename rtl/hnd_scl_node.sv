// Fast-node datapath: node LLR capture, penalty sums, reliability order and fork costs
//
// The walk's last f or g before a fast node writes the node's LLRs, and we take them
// from the PE outputs as they are written. Rate-0 and REP nodes only need the two
// penalty sums per path, accumulated one PE word a cycle. Rate-1 and SPC nodes keep
// all 32 LLRs, and hnd_scl_rank finds the eight least reliable of each path in two
// registered steps. Each path's order and hard decisions then follow the slots at
// every fork, and the costs of the next fork are prepared per candidate, so the new
// slots have them on placement.
module hnd_scl_node
  import hnd_pkg::*;
#(
    localparam int unsigned PeLanes = ListSize,
    localparam int unsigned StageW = $clog2(NMaxLog + 2),
    localparam int unsigned WordW = $clog2(NMax / (2 * PeLanes)),
    localparam int unsigned CostW = $clog2(NMax / 2 * LlrMax + 1),
    localparam int unsigned PosW = $clog2(FastNodeMax),
    localparam int unsigned MagW = LlrW - 1,
    localparam int unsigned CountW = $clog2(FastNodeMax + 1),
    localparam int unsigned ForkW = $clog2(ListSize + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Node set-up when the walk heads for it
    input logic                     begin_i,
    input logic        [StageW-1:0] stage_i,
    input node_class_e              class_i,

    // LLR capture from the PE writes or, at the root, from the channel operands
    input logic                                       cap_i,
    input logic                                       cap_root_i,
    input logic                                       cap_lend_i,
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
    input  logic                                           detach_lend_i,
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

  localparam int unsigned MaxWords = FastNodeMax / PeLanes;
  localparam int unsigned WordCountW = $clog2(NMax / PeLanes + 1);

  function automatic logic [MagW-1:0] magnitude(logic [LlrW-1:0] llr);
    return llr[LlrW-1] ? MagW'(-llr) : llr[MagW-1:0];
  endfunction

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
  logic                                           take;
  logic                                           cap_q;
  logic [ListSize-1:0][    PeLanes-1:0][LlrW-1:0] cap_llr_q;
  logic [ PeLanes-1:0]                            cap_lanes_q;
  logic [ListSize-1:0][FastNodeMax-1:0][LlrW-1:0] alpha_q;

  assign take = cap_i && (cap_root_i || cap_node_i);

  // Every node accumulates into its own bank of sums, so a Rate-0 node whose last word
  // is still on its way keeps its sums while the walk has moved on to the next node
  logic bank_q;
  logic cap_bank_q;
  logic detach_bank_q;
  logic detach_lend_q;
  logic rd_bank_q;
  logic own;
  logic [PeLanes-1:0] rd_lanes_q;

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
      detach_lend_q <= 1'b0;
    end else if (clear_i) begin
      words_q <= '0;
      cap_q   <= 1'b0;
    end else begin
      if (begin_i) begin
        stage_q <= stage_i;
        class_q <= class_i;
        words_q <= '0;
        bank_q  <= !bank_q;
      end else if (take && own) begin
        words_q <= words_q + (cap_lend_i ? WordCountW'(PeLanes) :
            cap_root_i ? WordCountW'(2) : WordCountW'(1));
      end
      cap_q      <= take && !cap_root_i;
      cap_bank_q <= rd_bank_q;
      rd_bank_q  <= bank_q;
      if (detach_i) begin
        detach_bank_q <= bank_q;
        detach_lend_q <= detach_lend_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    rd_lanes_q <= lane_valid[PeLanes-1:0];
    if (take) begin
      cap_llr_q   <= cap_llr_i;
      cap_lanes_q <= rd_lanes_q;
    end
    if (take && own) begin
      for (int s = 0; s < ListSize; s++) begin
        for (int j = 0; j < PeLanes; j++) begin
          if (cap_root_i) begin
            alpha_q[s][PeLanes*32'(cap_word_i)+j] <= cap_a_i[s][j];
            alpha_q[s][FastNodeMax/2+PeLanes*32'(cap_word_i)+j] <= cap_b_i[s][j];
          end else if (32'(cap_word_i) < MaxWords) begin
            alpha_q[s][PeLanes*32'(cap_word_i)+j] <= cap_llr_i[s][j];
          end
        end
      end
    end
  end

  // Penalty sums of Rate-0 and REP nodes
  logic [1:0][ListSize-1:0][CostW-1:0] sum0_q;
  logic [1:0][ListSize-1:0][CostW-1:0] sum1_q;

  always_ff @(posedge clk_i) begin
    if (cap_q) begin
      for (int s = 0; s < ListSize; s++) begin
        logic [CostW-1:0] add0;
        logic [CostW-1:0] add1;
        add0 = '0;
        add1 = '0;
        for (int j = 0; j < PeLanes; j++) begin
          if (cap_lanes_q[j] && cap_llr_q[s][j][LlrW-1]) begin
            add0 = add0 + CostW'(magnitude(cap_llr_q[s][j]));
          end
          if (cap_lanes_q[j] && !cap_llr_q[s][j][LlrW-1]) begin
            add1 = add1 + CostW'(magnitude(cap_llr_q[s][j]));
          end
        end
        sum0_q[cap_bank_q][s] <= sum0_q[cap_bank_q][s] + add0;
        sum1_q[cap_bank_q][s] <= sum1_q[cap_bank_q][s] + add1;
      end
    end
    if (begin_i) begin
      sum0_q[!bank_q] <= '0;
      sum1_q[!bank_q] <= '0;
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
        .llr_i  (alpha_q[s]),
        .order_o(order_d[s])
    );
  end

  // Node state of every slot
  logic        [ListSize-1:0][FastNodeMax-1:0] beta_perm;
  logic        [ListSize-1:0][FastNodeMax-1:0] beta_view;
  fast_entry_t [ListSize-1:0][   ListSize-1:0] ord_q;
  logic        [ListSize-1:0][FastNodeMax-1:0] beta_q;
  logic        [   ForkW-1:0]                  fork_q;
  logic        [   ForkW-1:0]                  fork_end;
  logic        [ListSize-1:0][      CostW-1:0] cost0_q;
  logic        [ListSize-1:0][      CostW-1:0] cost1_q;

  assign fork_end = (class_q == ClsRate1) ?
      ((stage_q >= StageW'(3)) ? ForkW'(ListSize - 1) : ForkW'(1 << stage_q)) :
      ((stage_q >= StageW'(3)) ? ForkW'(ListSize) : ForkW'(1 << stage_q));

  // Costs of deciding the entry e: the bit that keeps beta costs nothing
  function automatic logic [1:0][CostW-1:0] fork_cost(logic spc, logic [MagW-1:0] mag, logic hard,
                                                      logic [MagW-1:0] first_mag, logic keep,
                                                      logic at_hard);
    logic [1:0][CostW-1:0] cost;
    logic [CostW-1:0] flip;
    if (!spc) begin
      cost[0] = hard ? CostW'(mag) : '0;
      cost[1] = hard ? '0 : CostW'(mag);
    end else begin
      flip = at_hard ? CostW'(mag) + CostW'(first_mag) : CostW'(mag) - CostW'(first_mag);
      cost[0] = keep ? flip : '0;
      cost[1] = keep ? '0 : flip;
    end
    return cost;
  endfunction

  // Hard decisions
  logic [ListSize-1:0][FastNodeMax-1:0] hard_d;

  always_comb begin
    for (int s = 0; s < ListSize; s++) begin
      for (int i = 0; i < FastNodeMax; i++) begin
        hard_d[s][i] = lane_valid[i] && alpha_q[s][i][LlrW-1];
      end
    end
  end

  // Next-fork costs of the child of every candidate
  logic [ListSize-1:0][1:0][1:0][CostW-1:0] next_cost;

  always_comb begin
    for (int s = 0; s < ListSize; s++) begin
      logic        [PosW-1:0] cur;
      fast_entry_t            nxt;
      logic                   flip;
      cur = ord_q[s][fork_q[SlotW-1:0]].pos;
      nxt = ord_q[s][SlotW'(fork_q+ForkW'(1))];
      for (int b = 0; b < 2; b++) begin
        flip = (1'(b) != beta_q[s][cur]);
        next_cost[s][b] = fork_cost(
          class_q == ClsSpc,
          nxt.mag,
          nxt.hard,
          ord_q[s][0].mag,
          beta_q[s][nxt.pos],
          (beta_q[s][ord_q[s][0].pos] ^ flip) == ord_q[s][0].hard
        );
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fork_q <= '0;
    end else if (clear_i || begin_i) begin
      fork_q <= '0;
    end else if (phase_q == 2'd1) begin
      fork_q <= (class_q == ClsSpc) ? ForkW'(1) : ForkW'(0);
    end else if (place_i && sorted_node) begin
      fork_q <= fork_q + ForkW'(1);
    end
  end

  // Parity of the hard decisions
  // We take the parity with the first ranking step, which keeps the 32-input parity tree
  // off the path from the second step into the decisions. The node's LLRs and size hold
  // until the decisions are loaded, so the value is the same.
  logic [ListSize-1:0] parity_d;
  logic [ListSize-1:0] parity_q;

  always_comb begin
    for (int s = 0; s < ListSize; s++) begin
      parity_d[s] = ^hard_d[s];
    end
  end

  always_ff @(posedge clk_i) begin
    if (rank_en) begin
      parity_q <= parity_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (phase_q == 2'd1) begin
      // Initial state: hard decisions, SPC parity on the least reliable position
      for (int s = 0; s < ListSize; s++) begin
        logic odd;
        logic [1:0][CostW-1:0] cost;
        odd = parity_q[s];
        ord_q[s] <= order_d[s];
        for (int i = 0; i < FastNodeMax; i++) begin
          beta_q[s][i] <= hard_d[s][i] ^
              ((class_q == ClsSpc) && odd && (order_d[s][0].pos == PosW'(i)));
        end
        if (class_q == ClsSpc) begin
          cost = fork_cost(1'b1, order_d[s][1].mag, order_d[s][1].hard, order_d[s][0].mag,
                           order_d[s][1].hard, !odd);
          cost0_q[s] <= cost[0] + (odd ? CostW'(order_d[s][0].mag) : '0);
          cost1_q[s] <= cost[1] + (odd ? CostW'(order_d[s][0].mag) : '0);
        end else begin
          cost = fork_cost(1'b0, order_d[s][0].mag, order_d[s][0].hard, '0, 1'b0, 1'b0);
          cost0_q[s] <= cost[0];
          cost1_q[s] <= cost[1];
        end
      end
    end else begin
      if (place_now_i && sorted_node) begin
        for (int f = 0; f < ListSize; f++) begin
          cost0_q[f] <= next_cost[place_now_src_i[f]][place_now_bit_i[f]][0];
          cost1_q[f] <= next_cost[place_now_src_i[f]][place_now_bit_i[f]][1];
        end
      end
      if (place_i && sorted_node) begin
        for (int f = 0; f < ListSize; f++) begin
          beta_q[f] <= beta_perm[f];
          ord_q[f]  <= ord_q[place_src_i[f]];
        end
      end
    end
  end

  // Decisions after a placement: the new slot takes its parent's and sets the forked bit
  function automatic logic [FastNodeMax-1:0] placed_beta(logic [SlotW-1:0] src, logic bit_value);
    logic [PosW-1:0] cur;
    logic [FastNodeMax-1:0] beta;
    cur  = ord_q[src][fork_q[SlotW-1:0]].pos;
    beta = beta_q[src];
    if ((class_q == ClsSpc) && (beta[cur] != bit_value)) begin
      beta[ord_q[src][0].pos] = !beta[ord_q[src][0].pos];
    end
    beta[cur] = bit_value;
    return beta;
  endfunction

  always_comb begin
    for (int f = 0; f < ListSize; f++) begin
      beta_perm[f] = placed_beta(place_src_i[f], place_bit_i[f]);
      beta_view[f] = beta_q[f];
      if (place_now_i && sorted_node) begin
        beta_view[f] = placed_beta(place_now_src_i[f], place_now_bit_i[f]);
      end
    end
  end

  // Outputs, already including a placement in its own cycle, so the last fork of a
  // node hands over its decisions at once
  logic [ListSize-1:0][FastNodeMax-1:0] u;

  always_comb begin
    for (int s = 0; s < ListSize; s++) begin
      u[s] = beta_view[s] & lane_valid;
      for (int h = 1; h < FastNodeMax; h = h * 2) begin
        if ((1 << stage_q) > h) begin
          for (int i = 0; i < FastNodeMax; i++) begin
            if ((i & h) == 0) begin
              u[s][i] = u[s][i] ^ u[s][i+h];
            end
          end
        end
      end
      info_o[s] = (class_q == ClsSpc) ? (u[s] >> 1) : u[s];
      for (int i = 0; i < FastNodeMax; i++) begin
        beta_o[s][i] = beta_view[s][i&((1<<stage_q)-1)];
      end
    end
  end

  assign next_cost_o = next_cost;
  // A Rate-0 node captured with borrowed PEs has its one path's sum spread over the slots
  logic [CostW-1:0] lend_total_q;

  always_ff @(posedge clk_i) begin
    logic [CostW-1:0] total;
    total = '0;
    for (int p = 0; p < ListSize; p++) begin
      total = total + sum0_q[detach_bank_q][p];
    end
    lend_total_q <= total;
  end

  always_comb begin
    prev_cost0_o = sum0_q[detach_bank_q];
    if (detach_lend_q) begin
      prev_cost0_o[0] = lend_total_q;
    end
  end

  assign info_count_o = CountW'(1 << stage_q) - CountW'(class_q == ClsSpc);

  always_comb begin
    ready_o = 1'b0;
    cost0_o = cost0_q;
    cost1_o = cost1_q;
    forks_o = fork_end - ForkW'(class_q == ClsSpc);
    if (!sorted_node) begin
      ready_o = all_in && !cap_q;
      cost0_o = sum0_q[bank_q];
      cost1_o = sum1_q[bank_q];
    end else begin
      ready_o = (phase_q == 2'd2);
    end
  end

  `HND_ASSERT(a_bank_free, begin_i |-> !(cap_q && (cap_bank_q != bank_q)))
  `HND_ASSERT(a_lend_rate0, (take && own && cap_lend_i) |-> (class_q == ClsRate0))
  `HND_ASSERT(a_root_small, (cap_i && cap_root_i) |-> (stage_q == StageW'($clog2(FastNodeMax))))
  `HND_ASSERT(a_capture_count, (take && own) |-> (words_q < words_need))
  `HND_ASSERT(a_late_word_rate0, (take && !own) |-> (detach_bank_q == rd_bank_q))
  `HND_ASSERT(a_fork_range, (place_i && sorted_node) |-> (fork_q < fork_end))
  `HND_ASSERT(a_parity_held, (phase_q == 2'd1) |-> (parity_q == parity_d))
  `HND_ASSERT(a_sorted_small, (sorted_node && all_in) |-> (stage_q <= StageW'($clog2(FastNodeMax))))
  `HND_ASSERT(a_known, !$isunknown({clear_i, begin_i, cap_i, place_i, place_now_i, phase_q}))

endmodule
