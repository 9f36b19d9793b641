// Input interleaver walk of the CRC unit
//
// We scan the 164-entry interleaver pattern eight entries a cycle, drop the entries that
// the job's K removes and queue the rest in decode order. Pattern entry pi maps to input
// position p = pi + K - 164, so its CRC column col[K-1-p] = col[163-pi] does not depend
// on K, and pi >= 140 marks a CRC bit. The apply stage pops up to eight bits a cycle.
module hnd_crc_pos
  import hnd_pkg::*;
#(
    localparam int unsigned BitLanes = ListSize,
    localparam int unsigned PopW = $clog2(BitLanes + 1),
    localparam int unsigned Depth = 2 * BitLanes,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            flush_i,
    input  logic                            start_i,
    input  logic [      KW-1:0]             k_i,
    input  logic [    PopW-1:0]             pop_i,
    output logic [  CountW-1:0]             avail_o,
    output logic [BitLanes-1:0][CrcLen-1:0] col_o,
    output logic [BitLanes-1:0][    KW-1:0] pos_o,
    output logic [BitLanes-1:0]             crc_o
);

  `include "hnd_assert.svh"

  localparam int unsigned Groups = (KMax + BitLanes - 1) / BitLanes;
  localparam int unsigned GroupW = $clog2(Groups + 1);
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned RankW = $clog2(BitLanes);

  typedef struct packed {
    logic              crc;
    logic [CrcLen-1:0] col;
    logic [KW-1:0]     pos;
  } entry_t;

  // Scan state
  logic                             running_q;
  logic   [  GroupW-1:0]            group_q;
  logic   [      KW-1:0]            k_q;
  logic                             issue;

  // Lookup stage
  logic                             stage_valid_q;
  logic   [BitLanes-1:0]            stage_keep_q;
  logic   [BitLanes-1:0][RankW-1:0] stage_rank_q;
  logic   [    PopW-1:0]            stage_num_q;
  entry_t [BitLanes-1:0]            stage_entry_q;

  logic   [BitLanes-1:0]            lane_keep;
  logic   [BitLanes-1:0][RankW-1:0] lane_rank;
  logic   [    PopW-1:0]            lane_num;
  entry_t [BitLanes-1:0]            lane_entry;

  // Position queue
  entry_t [   Depth-1:0]            fifo_q;
  logic   [    PtrW-1:0]            wr_q;
  logic   [    PtrW-1:0]            rd_q;
  logic   [  CountW-1:0]            count_q;
  logic   [    PopW-1:0]            push_num;

  // Pattern lookup for the current group
  always_comb begin
    logic [KW-1:0] index;
    logic [KW-1:0] pi;
    logic [KW:0] reach;
    logic [PopW-1:0] num;
    num = '0;
    for (int i = 0; i < BitLanes; i++) begin
      index = KW'(group_q) * KW'(BitLanes) + KW'(i);
      pi = hnd_tables_pkg::interleave(index);
      reach = {1'b0, pi} + {1'b0, k_q};
      lane_keep[i] = (index < KW'(KMax)) && (reach >= (KW + 1)'(KMax));
      lane_entry[i].crc = (pi >= KW'(AMax));
      lane_entry[i].col = hnd_tables_pkg::crc_col(KW'(KMax - 1) - pi);
      lane_entry[i].pos = reach[KW-1:0] - KW'(KMax);
      lane_rank[i] = RankW'(num);
      num = num + PopW'(lane_keep[i]);
    end
    lane_num = num;
  end

  // One more group fits when the queue, after this cycle's push and pop, has room for
  // eight. Counting the pop lets us scan a group every cycle while bits drain at eight a
  // cycle.
  always_comb begin
    logic [CountW:0] committed;
    committed = (CountW + 1)'(count_q) + (CountW + 1)'(push_num) - (CountW + 1)'(pop_i);
    issue = running_q && (group_q < GroupW'(Groups)) && (committed <= (CountW + 1)'(BitLanes));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q     <= 1'b0;
      group_q       <= '0;
      k_q           <= '0;
      stage_valid_q <= 1'b0;
    end else if (flush_i) begin
      running_q     <= 1'b0;
      group_q       <= '0;
      stage_valid_q <= 1'b0;
    end else if (start_i) begin
      running_q     <= 1'b1;
      group_q       <= '0;
      k_q           <= k_i;
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= issue;
      if (issue) begin
        group_q <= group_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      stage_keep_q  <= lane_keep;
      stage_rank_q  <= lane_rank;
      stage_num_q   <= lane_num;
      stage_entry_q <= lane_entry;
    end
  end

  // Queue write, kept lanes packed in lane order
  assign push_num = stage_valid_q ? stage_num_q : '0;

  always_ff @(posedge clk_i) begin
    if (stage_valid_q) begin
      for (int i = 0; i < BitLanes; i++) begin
        if (stage_keep_q[i]) begin
          fifo_q[wr_q+PtrW'(stage_rank_q[i])] <= stage_entry_q[i];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q    <= '0;
      rd_q    <= '0;
      count_q <= '0;
    end else if (flush_i || start_i) begin
      wr_q    <= '0;
      rd_q    <= '0;
      count_q <= '0;
    end else begin
      wr_q    <= wr_q + PtrW'(push_num);
      rd_q    <= rd_q + PtrW'(pop_i);
      count_q <= count_q + CountW'(push_num) - CountW'(pop_i);
    end
  end

  // Queue head, eight entries from the read pointer
  always_comb begin
    for (int i = 0; i < BitLanes; i++) begin
      col_o[i] = fifo_q[rd_q+PtrW'(i)].col;
      pos_o[i] = fifo_q[rd_q+PtrW'(i)].pos;
      crc_o[i] = fifo_q[rd_q+PtrW'(i)].crc;
    end
  end

  assign avail_o = count_q;

  `HND_ASSERT(pos_pop_le_avail, pop_i <= PopW'(BitLanes) && CountW'(pop_i) <= count_q)
  `HND_ASSERT(pos_no_overflow, count_q <= CountW'(Depth))
  `HND_ASSERT(pos_quiet_start, start_i |-> (pop_i == '0))
  `HND_ASSERT_KNOWN(pos_count_known, count_q)

endmodule
