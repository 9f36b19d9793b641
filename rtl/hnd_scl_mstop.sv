// Metric-stop threshold of the node being decided
//
// The job's table arrives from the register file's read port one or two cycles after
// the decode start and is kept in our own register until the next start. The step of
// a node is the sixteenth of the code that holds its last bit. We look
// the step's entry up one cycle and scale it by the mean channel magnitude the next, so
// a threshold is ready two cycles after the walk reaches a node. A Rate-0 node whose
// pass is deferred keeps its own threshold, because the walk has moved on by the time
// the pass is launched. The copy also holds the job's gate entry, which stays with the
// steps through both passes of the job.
module hnd_scl_mstop
  import hnd_pkg::*;
#(
    localparam int unsigned StageW = $clog2(NMaxLog + 2),
    localparam int unsigned SumW   = $clog2(NMax * LlrMax + 1),
    localparam int unsigned MeanW  = LlrW - 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Decode start, the job's table copy and its code
    input logic                   start_i,
    input logic                   load_i,
    input mstop_copy_t            table_i,
    input logic        [     3:0] n_log_i,
    input logic        [SumW-1:0] ch_sum_i,

    // Node being walked
    input logic [NMaxLog-1:0] node_pos_i,
    input logic [ StageW-1:0] node_stage_i,
    input logic               detach_i,

    // List passes
    input  logic                    launch_i,
    input  logic                    deferred_i,
    output logic [MstopThreshW-1:0] thresh_o,

    // Gate entry and mean channel magnitude of the job
    output logic [MstopEntryW-1:0] gate_entry_o,
    output logic [      MeanW-1:0] mean_o
);

  `include "hnd_assert.svh"

  localparam int unsigned ProductW = MstopEntryW + MeanW;

  mstop_table_t                    table_q;
  logic         [ MstopEntryW-1:0] gate_q;
  logic         [       MeanW-1:0] mean_q;
  logic         [  MstopStepW-1:0] step;
  logic         [  MstopStepW-1:0] node_step_q;
  logic         [  MstopStepW-1:0] thresh_step_q;
  logic         [ MstopEntryW-1:0] node_entry_q;
  logic         [ MstopEntryW-1:0] r0_entry_q;
  logic         [MstopThreshW-1:0] node_thresh_q;
  logic         [MstopThreshW-1:0] r0_thresh_q;

  // Step of the node's last bit
  always_comb begin
    logic [NMaxLog-1:0] last;
    last = node_pos_i + NMaxLog'((1 << node_stage_i) - 1);
    step = MstopStepW'({last, MstopStepW'(0)} >> n_log_i);
  end

  function automatic logic [MstopThreshW-1:0] scale(logic [MstopEntryW-1:0] entry,
                                                    logic [MeanW-1:0] mean);
    logic [ProductW-1:0] product;
    product = ProductW'(entry) * ProductW'(mean);
    return MstopThreshW'(product >> MstopFrac);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_q       <= '0;
      gate_q        <= '0;
      mean_q        <= '0;
      node_step_q   <= '0;
      thresh_step_q <= '0;
      node_entry_q  <= '0;
      r0_entry_q    <= '0;
      node_thresh_q <= '0;
      r0_thresh_q   <= '0;
    end else begin
      if (load_i) begin
        table_q <= table_i.steps;
        gate_q  <= table_i.gate;
      end
      mean_q        <= MeanW'(ch_sum_i >> n_log_i);
      node_step_q   <= step;
      node_entry_q  <= table_q[step];
      thresh_step_q <= node_step_q;
      node_thresh_q <= scale(node_entry_q, mean_q);
      if (detach_i) begin
        r0_entry_q <= table_q[step];
      end
      r0_thresh_q <= scale(r0_entry_q, mean_q);
    end
  end

  assign thresh_o     = deferred_i ? r0_thresh_q : node_thresh_q;
  assign gate_entry_o = gate_q;
  assign mean_o       = mean_q;

  // Copy tracking: the table register, the looked-up entries and the thresholds each
  // hold the current decode's table from one cycle later than the stage before
  logic copied_q;
  logic entry_copied_q;
  logic thresh_copied_q;
  logic r0_copied_q;
  logic r0_thresh_copied_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copied_q           <= 1'b0;
      entry_copied_q     <= 1'b0;
      thresh_copied_q    <= 1'b0;
      r0_copied_q        <= 1'b0;
      r0_thresh_copied_q <= 1'b0;
    end else begin
      copied_q           <= !start_i && (copied_q || load_i);
      entry_copied_q     <= !start_i && copied_q;
      thresh_copied_q    <= !start_i && entry_copied_q;
      r0_copied_q        <= !start_i && (detach_i ? copied_q : r0_copied_q);
      r0_thresh_copied_q <= !start_i && r0_copied_q;
    end
  end

  `HND_ASSERT(a_copy_before_use, launch_i |-> (deferred_i ? r0_thresh_copied_q : thresh_copied_q))
  `HND_ASSERT(a_one_copy, load_i |-> !copied_q)

  // A launch of the walk's node finds its own threshold settled
  `HND_ASSERT(a_thresh_settled,
              (launch_i && !deferred_i) |-> (thresh_step_q == step && node_step_q == step))
  `HND_ASSERT(a_deferred_settled, (launch_i && deferred_i) |-> (!detach_i && !$past(detach_i)))

endmodule
