// Pointer table proof harness: every tracked path reads its own data through its row
module fv_pathmem
  import hnd_pkg::*;
#(
    parameter  int unsigned NumSlots  = 4,
    parameter  int unsigned NumStages = 3,
    localparam int unsigned BlockW    = $clog2(NumSlots),
    localparam int unsigned StageW    = $clog2(NumStages + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                            init_i,
    input logic [NumSlots-1:0]             live_i,
    input logic                            fork_i,
    input logic [NumSlots-1:0][BlockW-1:0] parent_i,
    input logic                            wr_i,
    input logic [  StageW-1:0]             wr_stage_i,
    input logic [NumSlots-1:0]             wr_mask_i,
    input logic                            rd_i,
    input logic [  StageW-1:0]             rd_stage_i
);

  typedef logic [NumSlots-1:0][NumStages-1:0][BlockW-1:0] table_t;
  typedef logic [NumStages-1:0][BlockW-1:0] row_t;

  logic [NumSlots-1:0][BlockW-1:0] rd_block_o;

  hnd_pathmem #(
      .NumSlots (NumSlots),
      .NumStages(NumStages)
  ) u_dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .init_i    (init_i),
      .live_i    (live_i),
      .fork_i    (fork_i),
      .parent_i  (parent_i),
      .wr_i      (wr_i),
      .wr_stage_i(wr_stage_i),
      .wr_mask_i (wr_mask_i),
      .rd_i      (rd_i),
      .rd_stage_i(rd_stage_i),
      .rd_block_o(rd_block_o)
  );

  table_t pointer;

  assign pointer = u_dut.ptr_q;

  // Tracked paths: every slot after a decode start, the new list at a fork, and a path
  // leaves as soon as it is no longer live. Between a placement and its fork the list
  // runs one cycle or more ahead of the rows, so the new list counts only from the fork.
  logic [NumSlots-1:0] list_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_q <= '0;
    end else if (init_i) begin
      list_q <= '1;
    end else if (fork_i) begin
      list_q <= live_i;
    end else begin
      list_q <= list_q & live_i;
    end
  end

  // Shadow of the block each path expects at each stage, and whether that block has
  // since been overwritten for another path
  table_t                               expect_q;
  logic   [NumSlots-1:0][NumStages-1:0] stale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumSlots; s++) begin
        for (int t = 0; t < NumStages; t++) begin
          expect_q[s][t] <= BlockW'(s);
        end
      end
      stale_q <= '0;
    end else if (init_i) begin
      for (int s = 0; s < NumSlots; s++) begin
        for (int t = 0; t < NumStages; t++) begin
          expect_q[s][t] <= BlockW'(s);
        end
      end
      stale_q <= '0;
    end else if (fork_i) begin
      for (int s = 0; s < NumSlots; s++) begin
        expect_q[s] <= expect_q[parent_i[s]];
        stale_q[s]  <= stale_q[parent_i[s]];
      end
    end else if (wr_i) begin
      for (int s = 0; s < NumSlots; s++) begin
        if (wr_mask_i[s]) begin
          expect_q[s][wr_stage_i] <= BlockW'(s);
          stale_q[s][wr_stage_i]  <= 1'b0;
        end else if (wr_mask_i[expect_q[s][wr_stage_i]]) begin
          stale_q[s][wr_stage_i] <= 1'b1;
        end
      end
    end
  end

  // Rows of the parents at a fork
  logic                                           fork_q;
  logic [NumSlots-1:0][NumStages-1:0][BlockW-1:0] parent_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fork_q <= 1'b0;
    end else begin
      fork_q <= fork_i && !init_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NumSlots; s++) begin
      parent_row_q[s] <= pointer[parent_i[s]];
    end
  end

  // Properties
  function automatic logic row_valid(int unsigned p, int unsigned t);
    return !list_q[p] || (pointer[p][t] == expect_q[p][t] && !stale_q[p][t]);
  endfunction

  function automatic logic no_shared_overwrite(int unsigned q, int unsigned p);
    return !(wr_i && wr_mask_i[q] && live_i[p] && pointer[p][wr_stage_i] == BlockW'(q))
        || wr_mask_i[p];
  endfunction

  function automatic logic read_valid(int unsigned p);
    return !(rd_i && list_q[p] && live_i[p]) || rd_block_o[p] == expect_q[p][rd_stage_i];
  endfunction

  // Engine contract: one update a cycle, every live path writes, parents are tracked
  function automatic logic parents_tracked();
    logic ok;
    ok = 1'b1;
    for (int s = 0; s < NumSlots; s++) begin
      ok = ok && (!live_i[s] || list_q[parent_i[s]]);
    end
    return ok;
  endfunction

`ifdef FORMAL
  // Reset in the first cycle
  logic init_done_q = 1'b0;

  always_ff @(posedge clk_i) begin
    init_done_q <= 1'b1;
  end

  always_comb begin
    if (!init_done_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assume ((32'(init_i) + 32'(fork_i) + 32'(wr_i)) <= 1);
      assume (!wr_i || (wr_stage_i < StageW'(NumStages) && wr_mask_i == live_i));
      assume (!rd_i || rd_stage_i < StageW'(NumStages));
      assume (!fork_i || parents_tracked());
    end
  end

  for (genvar p = 0; p < NumSlots; p++) begin : gen_path
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        for (int t = 0; t < NumStages; t++) begin
          assert (row_valid(p, t));
        end
        for (int q = 0; q < NumSlots; q++) begin
          if (q != p) begin
            assert (no_shared_overwrite(q, p));
          end
        end
        assert (!fork_q || pointer[p] == parent_row_q[p]);
        assert (read_valid(p));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    cover (rst_ni && fork_q && list_q[NumSlots-1] && parent_row_q[NumSlots-1] != pointer[0]
           && $countones(list_q) == NumSlots);
  end
`else
  // Simulation: the engine contract and the same properties as concurrent assertions
  p_one_update :
  assume property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({init_i, fork_i, wr_i}));

  p_all_live_write :
  assume property (@(posedge clk_i) disable iff (!rst_ni) wr_i |-> wr_mask_i == live_i);

  p_parents_tracked :
  assume property (@(posedge clk_i) disable iff (!rst_ni) fork_i |-> parents_tracked());

  for (genvar p = 0; p < NumSlots; p++) begin : gen_path
    for (genvar t = 0; t < NumStages; t++) begin : gen_stage
      p_row_valid :
      assert property (@(posedge clk_i) disable iff (!rst_ni) row_valid(p, t))
      else $error("path %0d stage %0d points at a block it does not own", p, t);
    end

    p_fork_copy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (fork_i && !init_i) |=> pointer[p] == parent_row_q[p])
    else $error("slot %0d row differs from its parent's after a fork", p);

    p_read_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni) read_valid(p))
    else $error("slot %0d reads a block it does not own", p);
  end
`endif

endmodule
