// Fast-node sequence: the nodes of a decode in walk order, classified from the info mask
//
// Starting at position 0, we take the largest node that starts at the position, fits
// under the position's alignment and is a fast node (or the single bit), queue it, and
// move on by its size. One node takes two cycles: the first fetches the 32-bit mask
// window and the zero flags of the 32-bit chunks at the position, the second picks
// the stage. The controller pops one node per tree step and is always behind.
module hnd_scl_nodeseq
  import hnd_pkg::*;
#(
    localparam int unsigned StageW = $clog2(NMaxLog + 2),
    localparam int unsigned Chunks = NMax / FastNodeMax,
    localparam int unsigned WinW   = $clog2(FastNodeMax),
    localparam int unsigned Depth  = 4,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic            start_i,
    input logic            clear_i,
    input logic [NMax-1:0] mask_i,
    input logic [     3:0] n_log_i,

    input  logic                     pop_i,
    output logic                     valid_o,
    output logic        [StageW-1:0] stage_o,
    output node_class_e              class_o
);

  `include "hnd_assert.svh"

  typedef struct packed {
    logic [NMaxLog-1:0] pos;
    logic [StageW-1:0]  stage;
    node_class_e        cls;
  } node_t;

  // Zero flags of the 32-bit mask chunks; the mask is held for the whole decode
  logic [Chunks-1:0] zero_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_q <= '0;
    end else begin
      for (int c = 0; c < Chunks; c++) begin
        zero_q[c] <= (mask_i[FastNodeMax*c+:FastNodeMax] == '0);
      end
    end
  end

  // Walk state
  logic                   run_q;
  logic                   fetch_q;
  logic [      NMaxLog:0] pos_q;
  logic [            3:0] n_log_q;

  // Fetch stage
  logic [FastNodeMax-1:0] win_q;
  logic [     Chunks-1:0] zwin_q;
  logic [     StageW-1:0] align_q;
  logic [FastNodeMax-1:0] win_d;
  logic [     StageW-1:0] align_d;

  always_comb begin
    win_d   = mask_i[FastNodeMax*pos_q[NMaxLog-1:WinW]+:FastNodeMax] >> pos_q[WinW-1:0];
    align_d = StageW'(n_log_q);
    for (int b = NMaxLog - 1; b >= 0; b--) begin
      if (pos_q[b]) begin
        align_d = StageW'(b);
      end
    end
  end

  // Pick stage
  node_t             node_d;
  logic  [NMaxLog:0] next_pos;

  always_comb begin
    logic        [FastNodeMax-1:0] sub;
    logic                          zero;
    logic                          fits;
    node_class_e                   cls;
    node_d       = '0;
    node_d.pos   = pos_q[NMaxLog-1:0];
    node_d.stage = '0;
    node_d.cls   = win_q[0] ? ClsInfo : ClsFrozen;
    for (int t = 1; t <= NMaxLog; t++) begin
      fits = 1'b0;
      cls  = ClsRate0;
      if (t <= WinW) begin
        sub  = win_q & FastNodeMax'((64'd1 << (1 << t)) - 1);
        zero = (sub == '0);
        if (sub == FastNodeMax'((64'd1 << (1 << t)) - 1)) begin
          fits = 1'b1;
          cls  = ClsRate1;
        end else if (sub == FastNodeMax'(64'd1 << ((1 << t) - 1))) begin
          fits = 1'b1;
          cls  = ClsRep;
        end else if (t >= 2 && sub == FastNodeMax'((64'd1 << (1 << t)) - 2)) begin
          fits = 1'b1;
          cls  = ClsSpc;
        end
      end else begin
        zero = ((zwin_q | ~Chunks'((64'd1 << (1 << (t - WinW))) - 1)) == '1);
      end
      if (zero && (t < int'(n_log_q))) begin
        fits = 1'b1;
        cls  = ClsRate0;
      end
      if (fits && (t <= int'(align_q))) begin
        node_d.stage = StageW'(t);
        node_d.cls   = cls;
      end
    end
    next_pos = pos_q + ((NMaxLog + 1)'(1) << node_d.stage);
  end

  // Node queue
  node_t [ Depth-1:0] fifo_q;
  logic  [CountW-1:0] count_q;
  logic               push;

  assign push = run_q && !fetch_q && (count_q != CountW'(Depth) || pop_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q   <= 1'b0;
      fetch_q <= 1'b0;
      pos_q   <= '0;
      n_log_q <= 4'(NMinLog);
      count_q <= '0;
      win_q   <= '0;
      zwin_q  <= '0;
      align_q <= '0;
    end else if (clear_i || start_i) begin
      run_q   <= start_i;
      fetch_q <= 1'b1;
      pos_q   <= '0;
      n_log_q <= n_log_i;
      count_q <= '0;
    end else begin
      if (run_q && fetch_q) begin
        win_q   <= win_d;
        zwin_q  <= zero_q >> pos_q[NMaxLog-1:WinW];
        align_q <= align_d;
        fetch_q <= 1'b0;
      end
      if (push) begin
        pos_q   <= next_pos;
        fetch_q <= 1'b1;
        run_q   <= (next_pos != ((NMaxLog + 1)'(1) << n_log_q));
      end
      count_q <= count_q + CountW'(push) - CountW'(pop_i && valid_o);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      if (pop_i && valid_o) begin
        for (int e = 0; e < Depth - 1; e++) begin
          fifo_q[e] <= fifo_q[e+1];
        end
        fifo_q[count_q-CountW'(1)] <= node_d;
      end else begin
        fifo_q[count_q[CountW-2:0]] <= node_d;
      end
    end else if (pop_i && valid_o) begin
      for (int e = 0; e < Depth - 1; e++) begin
        fifo_q[e] <= fifo_q[e+1];
      end
    end
  end

  assign valid_o = (count_q != '0);
  assign stage_o = fifo_q[0].stage;
  assign class_o = fifo_q[0].cls;

  `HND_ASSERT(a_pop_valid, pop_i |-> valid_o)
  `HND_ASSERT(a_count_range, count_q <= CountW'(Depth))
  `HND_ASSERT(a_stage_aligned, push |-> ((node_d.pos & ((NMaxLog'(1) << node_d.stage) - 1)) == '0))
  `HND_ASSERT(a_known, !$isunknown({start_i, clear_i, pop_i, count_q, run_q}))

  // Test plan cover points; a node below the root means its parent was split
  `HND_COVER(NodeRate0_C, pop_i && (class_o == ClsRate0))
  `HND_COVER(NodeRate1_C, pop_i && (class_o == ClsRate1))
  `HND_COVER(NodeRep_C, pop_i && (class_o == ClsRep))
  `HND_COVER(NodeSpc_C, pop_i && (class_o == ClsSpc))
  `HND_COVER(NodeSplit_C, pop_i && (stage_o != StageW'(n_log_q)))

endmodule
