// Reliability order of one path's fast node
//
// The node's LLRs are ordered by magnitude, ties by index, and the eight least reliable
// positions go out in that order. In the first cycle each group of eight is sorted by an
// odd-even merge network, and each pair of groups is cut down to its eight smallest,
// which we register as two bitonic halves. In the second cycle both halves are sorted and
// then merged by counting, since every entry's place follows from how many entries of
// the other half come before it.
module hnd_scl_rank
  import hnd_pkg::*;
#(
    localparam int unsigned MagW = LlrW - 1,
    localparam int unsigned GroupSize = ListSize
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                                    step_i,
    input  logic        [FastNodeMax-1:0]           valid_i,
    input  logic        [FastNodeMax-1:0][LlrW-1:0] llr_i,
    output fast_entry_t [   ListSize-1:0]           order_o
);

  `include "hnd_assert.svh"

  localparam int unsigned NumHalves = 2;
  localparam int unsigned SortSteps = 19;

  // Mask of a one-lane node, the size the node's stage resets to
  localparam logic [FastNodeMax-1:0] LaneMaskReset = FastNodeMax'(1);

  typedef struct packed {
    logic [MagW-1:0]     mag;
    logic [FastPosW-1:0] pos;
  } key_t;

  typedef struct packed {
    key_t key;
    logic hard;
  } item_t;

  typedef item_t [GroupSize-1:0] group_t;

  // Comparators of the eight-input odd-even merge sort, six layers deep
  localparam int SortLow[SortSteps] = '{0, 2, 4, 6, 0, 1, 4, 5, 1, 5, 0, 1, 2, 3, 2, 3, 1, 3, 5};
  localparam int SortHigh[SortSteps] = '{1, 3, 5, 7, 2, 3, 6, 7, 2, 6, 4, 5, 6, 7, 4, 5, 2, 4, 6};

  function automatic logic [MagW-1:0] magnitude(logic [LlrW-1:0] llr);
    return llr[LlrW-1] ? MagW'(-llr) : llr[MagW-1:0];
  endfunction

  function automatic logic precedes(key_t a, key_t b);
    return a < b;
  endfunction

  function automatic group_t exchange(group_t in, int unsigned low, int unsigned high);
    group_t out;
    out = in;
    if (precedes(in[high].key, in[low].key)) begin
      out[low]  = in[high];
      out[high] = in[low];
    end
    return out;
  endfunction

  function automatic group_t sort_group(group_t in);
    group_t out;
    out = in;
    for (int c = 0; c < SortSteps; c++) begin
      out = exchange(out, SortLow[c], SortHigh[c]);
    end
    return out;
  endfunction

  function automatic group_t sort_bitonic(group_t in);
    group_t out;
    out = in;
    for (int d = GroupSize / 2; d > 0; d = d / 2) begin
      for (int i = 0; i < GroupSize; i++) begin
        if ((i & d) == 0) begin
          out = exchange(out, i, i + d);
        end
      end
    end
    return out;
  endfunction

  // Lane mask, registered in every instance
  // The node size is set at least a cycle before the step, and a registered copy keeps
  // the node's stage decode and its fanout out of the first cycle.
  logic [FastNodeMax-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= LaneMaskReset;
    end else begin
      valid_q <= valid_i;
    end
  end

  // Keys
  // A lane past the node's size keys as the largest magnitude. Its index is above every
  // lane of the node, so it still sorts behind all of them.
  item_t [FastNodeMax-1:0] items;

  always_comb begin
    for (int i = 0; i < FastNodeMax; i++) begin
      items[i].key.mag = valid_q[i] ? magnitude(llr_i[i]) : '1;
      items[i].key.pos = FastPosW'(i);
      items[i].hard    = llr_i[i][LlrW-1];
    end
  end

  // Groups sorted, pairs cut to their eight smallest
  // Every index of the upper group or half is above every index of the lower one, so
  // between the two the magnitudes alone decide, and equal ones keep the lower entry.
  group_t [NumHalves-1:0] half_d;
  group_t [NumHalves-1:0] half_q;

  always_comb begin
    for (int h = 0; h < NumHalves; h++) begin
      group_t low;
      group_t high;
      low  = sort_group(items[2*h*GroupSize+:GroupSize]);
      high = sort_group(items[(2*h+1)*GroupSize+:GroupSize]);
      for (int i = 0; i < GroupSize; i++) begin
        half_d[h][i] = (high[GroupSize-1-i].key.mag < low[i].key.mag) ? high[GroupSize-1-i] : low[i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      half_q <= half_d;
    end
  end

  // Halves sorted
  group_t [NumHalves-1:0] sorted;

  always_comb begin
    for (int h = 0; h < NumHalves; h++) begin
      sorted[h] = sort_bitonic(half_q[h]);
    end
  end

  // Merge by counting
  // second_first[i][j] is set when entry j of the second half comes before entry i of the
  // first. Only pairs with i + j below eight can both end among the eight smallest, so
  // the other pairs are never compared.
  logic [GroupSize-1:0][GroupSize-1:0] second_first;
  logic [GroupSize-1:0][  GroupSize:0] first_ahead;
  logic [GroupSize-1:0][  GroupSize:0] second_ahead;

  always_comb begin
    second_first = '0;
    for (int i = 0; i < GroupSize; i++) begin
      for (int j = 0; j < GroupSize - i; j++) begin
        second_first[i][j] = (sorted[1][j].key.mag < sorted[0][i].key.mag);
      end
    end
  end

  // Counts as thermometers: bit d is set when at least d entries of the other half come first
  always_comb begin
    for (int i = 0; i < GroupSize; i++) begin
      second_ahead[i][0] = 1'b1;
      first_ahead[i][0]  = 1'b1;
      for (int d = 1; d <= GroupSize; d++) begin
        second_ahead[i][d] = second_first[i][d-1];
        first_ahead[i][d]  = !second_first[d-1][i];
      end
    end
  end

  item_t [ListSize-1:0] merged;
  logic [ListSize-1:0][2*GroupSize-1:0] pick;

  always_comb begin
    pick = '0;
    for (int k = 0; k < ListSize; k++) begin
      for (int i = 0; i <= k; i++) begin
        pick[k][i] = second_ahead[i][k-i] && !second_ahead[i][k-i+1];
        pick[k][GroupSize+i] = first_ahead[i][k-i] && !first_ahead[i][k-i+1];
      end
    end
  end

  always_comb begin
    for (int k = 0; k < ListSize; k++) begin
      merged[k] = '0;
      for (int i = 0; i <= k; i++) begin
        merged[k] = merged[k] | (pick[k][i] ? sorted[0][i] : '0);
        merged[k] = merged[k] | (pick[k][GroupSize+i] ? sorted[1][i] : '0);
      end
    end
  end

  // Output
  // Rank r of a node with at most r lanes is lane r itself, which was keyed as the
  // largest magnitude, so it goes out with its own magnitude.
  always_comb begin
    for (int k = 0; k < ListSize; k++) begin
      order_o[k].pos  = merged[k].key.pos;
      order_o[k].mag  = valid_q[k] ? merged[k].key.mag : magnitude(llr_i[k]);
      order_o[k].hard = merged[k].hard;
    end
  end

  for (genvar k = 0; k < ListSize; k++) begin : gen_check
    `HND_ASSERT(a_one_pick, step_i |=> $onehot(pick[k]))
  end
  `HND_ASSERT(a_mask_settled, step_i |-> (valid_i == valid_q))
  `HND_ASSERT_KNOWN(a_step_known, step_i)

endmodule
