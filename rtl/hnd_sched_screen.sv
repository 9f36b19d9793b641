// CCE-energy screen of the slot scheduler
//
// We take each new job as the job table allocates it, one a cycle, and decide whether
// its CCE set carries less energy than T x AL. The two energy rows that hold the set are
// addressed a cycle ahead, from every walk request, and the soft-bit store returns them
// from a register. Stage 1 aligns the set to lane 0 and masks the lanes past AL, stage 2
// reduces the 16 lanes to a sum and a carry word, and stage 3 adds them to minus T x AL,
// so the sign is the verdict that the job table stores.

`include "hnd_assert.svh"

module hnd_sched_screen
  import hnd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic flush_i,

    input logic            read_i,
    input logic [CceW-1:0] read_cce_i,

    input logic             take_i,
    input logic [ JobW-1:0] job_i,
    input logic [ CceW-1:0] store_cce_i,
    input logic [      2:0] al_i,
    input logic [SizeW-1:0] a_i,

    input screen_file_t  screen_thresh_i,
    input mstop_bounds_t mstop_bounds_i,

    output logic        [EnergyReadPorts-1:0][EnergyRowW-1:0] energy_row_o,
    input  energy_row_t [EnergyReadPorts-1:0]                 energy_i,

    output logic            busy_o,
    output logic            verdict_valid_o,
    output logic [JobW-1:0] verdict_job_o,
    output logic            verdict_o
);

  localparam int unsigned LaneW = $clog2(EnergyRowCces);
  localparam int unsigned RowLanes = EnergyRowCces;
  localparam int unsigned DiffW = JobEnergyW + 2;

  // Terms left after each 3:2 level, and the number of levels down to two
  function automatic int unsigned terms_after(int unsigned levels);
    int unsigned n;
    n = RowLanes;
    for (int l = 0; l < int'(levels); l++) begin
      n = 2 * (n / 3) + n % 3;
    end
    return n;
  endfunction

  function automatic int unsigned csa_levels();
    int unsigned levels;
    levels = 0;
    for (int l = 0; l < int'(RowLanes); l++) begin
      if (terms_after(l) > 2) begin
        levels = l + 1;
      end
    end
    return levels;
  endfunction

  localparam int unsigned Levels = csa_levels();

  typedef logic [RowLanes-1:0][JobEnergyW-1:0] terms_t;

  // Row read, one cycle ahead of the take
  logic        [      LaneW-1:0]              offset;
  logic        [ 2*RowLanes-1:0][EnergyW-1:0] window;
  energy_row_t                                aligned;
  logic        [   RowLanes-1:0]              lane_used;
  logic        [         KW-1:0]              k;
  logic        [MstopClassW-1:0]              k_class;
  logic        [    EnergyW-1:0]              thresh;

  assign energy_row_o[0] = read_cce_i[CceW-1:LaneW];
  assign energy_row_o[1] = read_cce_i[CceW-1:LaneW] + 1'b1;

  // Stage 1: align and mask
  assign offset          = store_cce_i[LaneW-1:0];
  assign window          = {energy_i[1], energy_i[0]};

  always_comb begin
    for (int i = 0; i < RowLanes; i++) begin
      lane_used[i] = (al_i <= Al16) && (i < int'(al_cces(al_i)));
      aligned[i]   = lane_used[i] ? window[int'(offset)+i] : '0;
    end
  end

  assign k       = KW'(a_i) + KW'(CrcLen);
  assign k_class = mstop_class(k, mstop_bounds_i);
  assign thresh  = screen_thresh_i[mstop_index(al_i, k_class)];

  logic                      s1_valid_q;
  logic        [   JobW-1:0] s1_job_q;
  energy_row_t               s1_energy_q;
  logic        [EnergyW-1:0] s1_thresh_q;
  logic        [        2:0] s1_al_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= take_i && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_i) begin
      s1_job_q    <= job_i;
      s1_energy_q <= aligned;
      s1_thresh_q <= thresh;
      s1_al_q     <= al_i;
    end
  end

  // Stage 2: carry-save reduction. Every term stays below the job energy, which fits
  // JobEnergyW, so no carry is lost.
  terms_t terms;
  terms_t next_terms;

  always_comb begin
    terms = '0;
    for (int i = 0; i < RowLanes; i++) begin
      terms[i] = JobEnergyW'(s1_energy_q[i]);
    end
    for (int l = 0; l < int'(Levels); l++) begin
      next_terms = '0;
      for (int g = 0; g < int'(terms_after(l)) / 3; g++) begin
        next_terms[2*g] = terms[3*g] ^ terms[3*g+1] ^ terms[3*g+2];
        next_terms[2*g+1] = ((terms[3*g] & terms[3*g+1]) | (terms[3*g] & terms[3*g+2])
            | (terms[3*g+1] & terms[3*g+2])) << 1;
      end
      for (int r = 0; r < int'(terms_after(l)) % 3; r++) begin
        next_terms[2*(int'(terms_after(l))/3)+r] = terms[3*(int'(terms_after(l))/3)+r];
      end
      terms = next_terms;
    end
  end

  logic                  s2_valid_q;
  logic [      JobW-1:0] s2_job_q;
  logic [JobEnergyW-1:0] s2_sum_q;
  logic [JobEnergyW-1:0] s2_carry_q;
  logic [JobEnergyW-1:0] s2_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_job_q   <= s1_job_q;
      s2_sum_q   <= terms[0];
      s2_carry_q <= terms[1];
      s2_limit_q <= JobEnergyW'(s1_thresh_q) << s1_al_q;
    end
  end

  // Stage 3: final add, the job table registers the sign
  logic [DiffW-1:0] diff;

  assign diff            = DiffW'(s2_sum_q) + DiffW'(s2_carry_q) - DiffW'(s2_limit_q);

  assign verdict_valid_o = s2_valid_q && !flush_i;
  assign verdict_job_o   = s2_job_q;
  assign verdict_o       = diff[DiffW-1];
  assign busy_o          = s1_valid_q || s2_valid_q;

  // Assertions
  `HND_ASSERT(screen_set_in_rows, take_i |-> (al_i <= Al16) && (32'(store_cce_i) + 32'(al_cces(al_i
                                  )) <= CcesPerHalf))
  `HND_ASSERT_KNOWN(screen_known_ctrl, {busy_o, verdict_valid_o})
  `HND_ASSERT_KNOWN(screen_known_rows, read_i ? energy_row_o : '0)
  `HND_ASSERT(screen_take_read, take_i |-> $past(read_i) && ($past(read_cce_i) == store_cce_i))

endmodule
