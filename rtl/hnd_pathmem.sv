// Path pointer tables of the LLR memory
//
// For every path slot and stage we keep the physical block that the path reads at
// that stage. A fork copies the parent's row into the new slot, so no LLR moves, and
// a stage write by a path always lands in its own block and then points its row at
// it. Every live path computes the same stage at the same time, which is what keeps a
// shared block intact until its last reader has rewritten that stage.
module hnd_pathmem
  import hnd_pkg::*;
#(
    parameter int unsigned NumSlots = ListSize,
    parameter int unsigned NumStages = NMaxLog,
    localparam int unsigned BlockW = $clog2(NumSlots),
    localparam int unsigned StageW = $clog2(NumStages + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Decode start: every slot reads its own blocks
    input logic init_i,

    input logic [NumSlots-1:0] live_i,

    // Fork: slot s takes the row of parent_i[s]
    input logic                            fork_i,
    input logic [NumSlots-1:0][BlockW-1:0] parent_i,

    // Stage write by the slots in wr_mask_i into their own blocks
    input logic                wr_i,
    input logic [  StageW-1:0] wr_stage_i,
    input logic [NumSlots-1:0] wr_mask_i,

    // Block that each slot reads at rd_stage_i
    input  logic                            rd_i,
    input  logic [  StageW-1:0]             rd_stage_i,
    output logic [NumSlots-1:0][BlockW-1:0] rd_block_o
);

  `include "hnd_assert.svh"

  logic [NumSlots-1:0][NumStages-1:0][BlockW-1:0] ptr_q;
  logic [NumSlots-1:0][NumStages-1:0][BlockW-1:0] ptr_d;

  always_comb begin
    ptr_d = ptr_q;
    if (init_i) begin
      for (int s = 0; s < NumSlots; s++) begin
        for (int t = 0; t < NumStages; t++) begin
          ptr_d[s][t] = BlockW'(s);
        end
      end
    end else if (fork_i) begin
      for (int s = 0; s < NumSlots; s++) begin
        ptr_d[s] = ptr_q[parent_i[s]];
      end
    end else if (wr_i) begin
      for (int s = 0; s < NumSlots; s++) begin
        if (wr_mask_i[s]) begin
          ptr_d[s][wr_stage_i] = BlockW'(s);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumSlots; s++) begin
        for (int t = 0; t < NumStages; t++) begin
          ptr_q[s][t] <= BlockW'(s);
        end
      end
    end else begin
      ptr_q <= ptr_d;
    end
  end

  for (genvar s = 0; s < NumSlots; s++) begin : gen_read
    assign rd_block_o[s] = ptr_q[s][rd_stage_i];
  end

  // Pointer hazards
  `HND_ASSERT(a_known, !$isunknown({init_i, fork_i, wr_i, rd_i}))
  `HND_ASSERT(a_one_update, $onehot0({init_i, fork_i, wr_i}))
  `HND_ASSERT(a_wr_stage_range, wr_i |-> (wr_stage_i < StageW'(NumStages)))
  `HND_ASSERT(a_rd_stage_range, rd_i |-> (rd_stage_i < StageW'(NumStages)))
  `HND_ASSERT(a_writers_live, wr_i |-> ((wr_mask_i & ~live_i) == '0))
  // A read of the stage being written must find every writer's pointer already set,
  // which holds after the first word of a multi-word op
  for (genvar s = 0; s < NumSlots; s++) begin : gen_read_write
    `HND_ASSERT(a_read_of_written_stage,
                (rd_i && wr_i && (rd_stage_i == wr_stage_i) && wr_mask_i[s]) |->
                (ptr_q[s][wr_stage_i] == BlockW'(s)))
  end

  // A block overwritten for its owner is read by no other live path afterwards: every
  // live path that points at it rewrites the same stage in the same write.
  for (genvar q = 0; q < NumSlots; q++) begin : gen_owner
    for (genvar p = 0; p < NumSlots; p++) begin : gen_reader
      if (p != q) begin : gen_other
        `HND_ASSERT(a_no_shared_overwrite,
                    (wr_i && wr_mask_i[q] && live_i[p] && (ptr_q[p][wr_stage_i] == BlockW'(q)))
                    |-> wr_mask_i[p])
      end
    end
  end

endmodule
