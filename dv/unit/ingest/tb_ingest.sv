// Unit testbench of the CCE soft-bit store
module tb_ingest;
  import hnd_pkg::*;

  localparam int unsigned LastBeat = CceBeats - 1;
  localparam int unsigned Beat6Bits = 12 * LlrInW;
  localparam int unsigned ResetHold = 3;
  localparam int unsigned LastBeatLanes = CceLlrs - LastBeat * Lanes;
  localparam int unsigned MagMax = 31;
  localparam int unsigned SwapAge = 3;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // DUT ports
  logic                   tvalid;
  logic                   tready;
  logic [StreamW-1:0]     tdata;
  logic [CceW-1:0]        tuser;
  logic                   tlast;
  logic                   turn_start;
  logic                   swap;
  logic                   rd_en;
  logic [StoreAddrW-1:0]  rd_addr;
  logic [StreamW-1:0]     rd_data;
  logic [CcesPerHalf-1:0] dec_valid;
  logic                   ingest_half;
  logic                   framing_err;
  logic [EnergyReadPorts-1:0][EnergyRowW-1:0] energy_row;
  energy_row_t [EnergyReadPorts-1:0]          energy;
  logic                   energy_pending;

  hnd_ingest u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .s_axis_tvalid_i(tvalid),
    .s_axis_tready_o(tready),
    .s_axis_tdata_i (tdata),
    .s_axis_tuser_i (tuser),
    .s_axis_tlast_i (tlast),
    .turn_start_i   (turn_start),
    .swap_i         (swap),
    .store_rd_en_i  (rd_en),
    .store_rd_addr_i(rd_addr),
    .store_rd_data_o(rd_data),
    .dec_valid_o    (dec_valid),
    .energy_row_i   (energy_row),
    .energy_o       (energy),
    .energy_pending_o(energy_pending),
    .ingest_half_o  (ingest_half),
    .framing_err_o  (framing_err)
  );

  // Run settings
  int unsigned seed;
  int unsigned num_turns;
  int unsigned num_resets;
  longint unsigned max_cycles;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("turns=%d", num_turns)) num_turns = 30;
    if (!$value$plusargs("resets=%d", num_resets)) num_resets = 2;
    void'($urandom(seed));
    max_cycles = 64'(num_turns) * 6000 + 20000;
  end

  // Coverage tallies
  int unsigned cov_early_last = 0;
  int unsigned cov_no_last = 0;
  int unsigned cov_tuser_change = 0;
  int unsigned cov_seal_cut = 0;
  int unsigned cov_seal_on_last = 0;
  int unsigned cov_seal_mid_beat = 0;
  int unsigned cov_first_cycle_xfer = 0;
  int unsigned cov_resets = 0;
  int unsigned cov_stalled_sealed = 0;
  int unsigned words_checked = 0;
  int unsigned valid_cces_seen = 0;
  int unsigned turns_done = 0;
  int unsigned cov_kind_checked[6];
  int unsigned cov_garbage_checked = 0;
  int unsigned cov_invalid_checked = 0;
  int unsigned cov_half_checked[2];
  int unsigned cov_seal_last_swap_earliest = 0;
  int unsigned cov_seal_last_checked = 0;
  int unsigned cov_swap_held = 0;
  int unsigned cov_reset_mid_packet = 0;
  int unsigned cov_pending_at_reset = 0;
  int unsigned energies_checked = 0;

  // ------------------------------------------------------------------
  // Stream master: random packets, some malformed, with gaps
  // ------------------------------------------------------------------

  // Soft-bit content of a packet
  typedef enum int {
    DataRandom,
    DataMinus32,
    DataPlus31,
    DataZero,
    DataMinus31,
    DataMixed
  } data_e;

  typedef struct {
    logic [StreamW-1:0] data;
    logic [CceW-1:0]    user;
    logic               last;
    data_e              kind;
    logic               garbage;
  } beat_t;

  beat_t beat_queue[$];
  data_e tkind;
  logic tgarbage;
  int unsigned gap;
  logic xfer_seen;
  int unsigned addr_span = CcesPerHalf;

  function automatic logic [StreamW-1:0] random_word();
    return {$urandom(), $urandom(), $urandom()};
  endfunction

  function automatic logic [LlrInW-1:0] lane_value(data_e kind);
    logic [LlrInW-1:0] extremes[6] = '{6'h20, 6'h21, 6'h1f, 6'h00, 6'h01, 6'h3f};
    case (kind)
      DataMinus32: return 6'h20;
      DataPlus31:  return 6'h1f;
      DataZero:    return 6'h00;
      DataMinus31: return 6'h21;
      DataMixed:   return extremes[$urandom_range(5)];
      default:     return LlrInW'($urandom());
    endcase
  endfunction

  // Lanes 12 to 15 of beat 6 get the largest magnitudes, which the energy must ignore
  function automatic logic [StreamW-1:0] packet_word(data_e kind, int unsigned beat,
                                                     logic garbage);
    logic [StreamW-1:0] word;
    for (int unsigned l = 0; l < Lanes; l++) begin
      word[l*LlrInW+:LlrInW] = lane_value(kind);
      if (garbage && beat == LastBeat && l >= LastBeatLanes) begin
        word[l*LlrInW+:LlrInW] = $urandom_range(1) ? 6'h20 : 6'h1f;
      end
    end
    return word;
  endfunction

  function automatic logic [CceW-1:0] random_cce();
    return CceW'($urandom_range(addr_span - 1));
  endfunction

  task automatic push_packet();
    int unsigned kind = $urandom_range(99);
    int unsigned len;
    int unsigned change_at;
    logic [CceW-1:0] cce = random_cce();
    logic [CceW-1:0] other;
    int unsigned pick = $urandom_range(19);
    data_e content = (pick < 10) ? DataRandom : data_e'(pick % 5 + 1);
    logic garbage = $urandom_range(1);
    beat_t b;

    if (kind < 70) begin
      len = CceBeats;
      change_at = len;
    end else if (kind < 80) begin
      len = $urandom_range(LastBeat, 1);
      change_at = len;
    end else if (kind < 90) begin
      len = CceBeats + $urandom_range(4, 1);
      change_at = len;
    end else begin
      change_at = $urandom_range(LastBeat, 1);
      len = $urandom_range(CceBeats + 2, change_at + 1);
    end

    do other = CceW'($urandom()); while (other == cce);
    for (int unsigned i = 0; i < len; i++) begin
      b.data = packet_word(content, i, garbage);
      b.user = (i >= change_at) ? other : cce;
      b.last = (i == len - 1);
      b.kind = content;
      b.garbage = garbage;
      beat_queue.push_back(b);
    end
  endtask

  // ------------------------------------------------------------------
  // Turn and read-back sequencer
  // ------------------------------------------------------------------

  typedef enum int {
    SeqOpen,
    SeqSealed,
    SeqRead,
    SeqDone
  } seq_e;

  seq_e seq;
  int unsigned seq_wait;
  int unsigned seal_mode;
  int unsigned read_index;
  int unsigned open_cycles;
  int unsigned turn_age;
  logic sched_rule;
  int unsigned sweep_row;

  // Decode-half reads around the turn, stopped in the swap cycle
  task automatic random_read();
    if ($urandom_range(3) == 0) begin
      rd_en <= 1'b1;
      rd_addr <= {CceW'($urandom_range(addr_span - 1)), BeatW'($urandom_range(LastBeat))};
    end
  endtask

  // Swap wait after the seal: none in half of the turns, so the swap comes at its earliest
  function automatic int unsigned swap_wait();
    return $urandom_range(1) ? 0 : $urandom_range(24, 1);
  endfunction

  // Stream and sequencer both change their outputs at the negative edge. The beat is
  // chosen first so that a seal can be aimed at it.
  always @(negedge clk or negedge rst_n) begin
    logic next_valid;
    logic next_last;
    logic aim_hit;

    if (!rst_n) begin
      tvalid <= 1'b0;
      tdata <= random_word();
      tuser <= '0;
      tlast <= 1'b0;
      tkind <= DataRandom;
      tgarbage <= 1'b0;
      beat_queue.delete();
      gap <= 0;
      seq <= SeqOpen;
      seq_wait <= $urandom_range(200, 20);
      seal_mode <= $urandom_range(2);
      open_cycles <= 0;
      turn_start <= 1'b0;
      swap <= 1'b0;
      rd_en <= 1'b0;
      rd_addr <= '0;
      read_index <= 0;
      turn_age <= 0;
      sched_rule <= 1'b1;
      sweep_row <= 0;
      energy_row <= '0;
    end else begin
      // Stream beat, held until accepted
      if (xfer_seen) void'(beat_queue.pop_front());
      next_valid = tvalid;
      next_last = tlast;
      // The stream stops once the last turn is read back, so that the error pulse of the
      // last beat is counted before the totals are compared
      if (tvalid && !xfer_seen) begin
        // held
      end else if (seq == SeqDone) begin
        next_valid = 1'b0;
      end else if (gap != 0) begin
        next_valid = 1'b0;
        gap <= gap - 1;
      end else begin
        if (beat_queue.size() == 0) push_packet();
        next_valid = 1'b1;
        next_last = beat_queue[0].last;
        tdata <= beat_queue[0].data;
        tuser <= beat_queue[0].user;
        tkind <= beat_queue[0].kind;
        tgarbage <= beat_queue[0].garbage;
        gap <= ($urandom_range(3) == 0) ? $urandom_range(4) : 0;
      end
      tvalid <= next_valid;
      tlast <= next_last;

      // Seal aimed at a TLAST beat or at a beat inside a packet
      aim_hit = next_valid && tready && !model_sealed &&
          (seal_mode == 1 ? next_last : (!next_last && model_state == PktOpen));

      // Energy rows: a sweep on port 0 and a random row on port 1, in every cycle
      energy_row[0] <= EnergyRowW'(sweep_row);
      energy_row[1] <= EnergyRowW'($urandom());
      sweep_row <= (sweep_row + 1) % EnergyRows;

      turn_start <= 1'b0;
      swap <= 1'b0;
      rd_en <= 1'b0;
      case (seq)
        SeqOpen: begin
          random_read();
          open_cycles <= open_cycles + 1;
          if (seq_wait != 0) begin
            seq_wait <= seq_wait - 1;
          end else if (seal_mode == 0 || open_cycles > 400 || aim_hit) begin
            turn_start <= 1'b1;
            seq <= SeqSealed;
            seq_wait <= swap_wait();
            turn_age <= 1;
          end
        end
        // The scheduler swaps from turn age 3 on and never while an energy write is
        // pending. In the other turns the swap comes as early as the store itself allows,
        // which lets a pending energy write hold it.
        SeqSealed: begin
          turn_age <= turn_age + 1;
          if (seq_wait != 0) begin
            seq_wait <= seq_wait - 1;
            random_read();
          end else if ((sched_rule && turn_age < SwapAge) || energy_pending) begin
            if (energy_pending && (!sched_rule || turn_age >= SwapAge)) cov_swap_held++;
            random_read();
          end else begin
            swap <= 1'b1;
            seq <= SeqRead;
            read_index <= 0;
          end
        end
        SeqRead: begin
          if (read_index == CcesPerHalf * CceBeats) begin
            turns_done <= turns_done + 1;
            seq <= (turns_done + 1 >= num_turns) ? SeqDone : SeqOpen;
            seq_wait <= $urandom_range(300);
            seal_mode <= $urandom_range(2);
            sched_rule <= ($urandom_range(3) != 0);
            open_cycles <= 0;
            addr_span <= ($urandom_range(3) == 0) ? 16 : CcesPerHalf;
          end else if ($urandom_range(3) != 0) begin
            rd_en <= 1'b1;
            rd_addr <= {CceW'(read_index / CceBeats), BeatW'(read_index % CceBeats)};
            read_index <= read_index + 1;
          end else if ($urandom_range(7) == 0) begin
            // Stray read of the unused word of a CCE
            rd_en <= 1'b1;
            rd_addr <= {CceW'($urandom()), BeatW'(CceBeats)};
          end
        end
        default: ;
      endcase
    end
  end

  // ------------------------------------------------------------------
  // Reference model of the store
  // ------------------------------------------------------------------

  typedef enum int {
    PktIdle,
    PktOpen,
    PktDrop
  } pkt_e;

  logic [StreamW-1:0] model_mem[2][StoreWords];
  logic [CcesPerHalf-1:0] model_valid[2];
  int unsigned model_energy[2][CcesPerHalf];
  data_e model_kind[2][CcesPerHalf];
  logic model_garbage[2][CcesPerHalf];
  int unsigned model_acc;
  logic model_completed;
  logic [1:0] model_pending;
  int unsigned model_age;
  logic model_rule;
  logic seal_last_open;
  logic [CceW-1:0] seal_last_cce;
  logic seal_last_check;
  logic seal_last_half;
  logic model_half;
  logic model_sealed;
  logic model_first;
  pkt_e model_state;
  int unsigned model_beats;
  logic [CceW-1:0] model_cce;
  longint unsigned model_errs = 0;
  longint unsigned model_errs_hist[2];
  longint unsigned dut_errs = 0;

  logic energy_check;
  logic energy_expect_half;
  int unsigned energy_expect_row[EnergyReadPorts];
  logic energy_expect_valid[EnergyReadPorts][EnergyRowCces];
  int unsigned energy_expect[EnergyReadPorts][EnergyRowCces];

  logic rd_pending;
  logic rd_check;
  logic [StreamW-1:0] rd_expect;
  logic [StoreAddrW-1:0] rd_expect_addr;
  longint unsigned cycle = 0;

  // Energy of one beat, from the lanes as signed numbers
  function automatic int unsigned beat_energy(logic [StreamW-1:0] data, int unsigned beat);
    int unsigned total = 0;
    int unsigned lanes = (beat == LastBeat) ? LastBeatLanes : Lanes;
    for (int unsigned l = 0; l < lanes; l++) begin
      int value = $signed(data[l*LlrInW+:LlrInW]);
      int unsigned magnitude = (value < 0) ? -value : value;
      total += (magnitude > MagMax) ? MagMax : magnitude;
    end
    return total;
  endfunction

  task automatic model_beat();
    logic cce_changed = (model_state == PktOpen) && (tuser != model_cce);

    if (model_state == PktDrop) begin
      if (tlast) model_state = PktIdle;
      return;
    end
    if (cce_changed) begin
      model_errs++;
      cov_tuser_change++;
      model_state = tlast ? PktIdle : PktDrop;
      return;
    end

    if (model_state == PktIdle) begin
      model_state = PktOpen;
      model_beats = 0;
      model_cce = tuser;
      model_valid[model_half][tuser] = 1'b0;
      model_acc = 0;
    end
    model_mem[model_half][{tuser, BeatW'(model_beats)}] = tdata;
    model_acc += beat_energy(tdata, model_beats);
    model_beats++;

    if (tlast && model_beats == CceBeats) begin
      model_valid[model_half][tuser] = 1'b1;
      model_energy[model_half][tuser] = model_acc;
      model_kind[model_half][tuser] = tkind;
      model_garbage[model_half][tuser] = tgarbage;
      model_completed = 1'b1;
      model_state = PktIdle;
    end else if (tlast) begin
      model_errs++;
      cov_early_last++;
      model_state = PktIdle;
    end else if (model_beats == CceBeats) begin
      model_errs++;
      cov_no_last++;
      model_state = PktDrop;
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_half = 1'b0;
      model_sealed = 1'b0;
      model_first = 1'b1;
      model_state = PktIdle;
      model_beats = 0;
      model_valid[0] = '0;
      model_valid[1] = '0;
      model_pending = '0;
      model_age = 0;
      seal_last_open = 1'b0;
      seal_last_check = 1'b0;
      rd_pending = 1'b0;
      energy_check = 1'b0;
      xfer_seen <= 1'b0;
      model_errs_hist[0] = model_errs;
      model_errs_hist[1] = model_errs;
      // A pulse registered before the reset is lost with it
      dut_errs = model_errs;
    end else begin
      cycle++;
      if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);

      // Stream ready
      if (tready !== (!model_sealed && !model_first)) begin
        $fatal(1, "cycle %0d: TREADY %b, expected %b", cycle, tready,
               !model_sealed && !model_first);
      end
      if (model_first && tvalid) cov_first_cycle_xfer++;
      if (model_sealed && tvalid) cov_stalled_sealed++;
      model_first = 1'b0;

      // Framing error pulses, at most two cycles late
      if (framing_err === 1'b1) dut_errs++;
      else if (framing_err !== 1'b0) $fatal(1, "framing_err unknown");

      // Pending energy writes: the two cycles after the TLAST beat of a complete CCE
      if (energy_pending !== (model_pending != '0)) begin
        $fatal(1, "cycle %0d: energy_pending_o %b, expected %b", cycle, energy_pending,
               model_pending != '0);
      end

      // Energy rows addressed in the previous cycle, from the decode half of that cycle
      if (energy_check) begin
        for (int unsigned p = 0; p < EnergyReadPorts; p++) begin
          for (int unsigned c = 0; c < EnergyRowCces; c++) begin
            int unsigned index;
            index = energy_expect_row[p] * EnergyRowCces + c;
            if (energy[p][c] !== EnergyW'(energy_expect[p][c])) begin
              $fatal(1, "cycle %0d: energy of CCE %0d in half %b is %0d, expected %0d (valid %b)",
                     cycle, index, energy_expect_half, energy[p][c], energy_expect[p][c],
                     energy_expect_valid[p][c]);
            end
            energies_checked++;
            if (energy_expect_valid[p][c]) begin
              cov_kind_checked[model_kind[energy_expect_half][index]]++;
              cov_half_checked[energy_expect_half]++;
              if (model_garbage[energy_expect_half][index]) cov_garbage_checked++;
              if (seal_last_check && seal_last_half == energy_expect_half &&
                  seal_last_cce == index) begin
                cov_seal_last_checked++;
                seal_last_check = 1'b0;
              end
            end else begin
              cov_invalid_checked++;
            end
          end
        end
      end

      // Energy rows of this cycle, checked at the next edge. An entry whose valid bit is
      // clear reads as zero.
      energy_check = 1'b1;
      energy_expect_half = !model_half;
      for (int unsigned p = 0; p < EnergyReadPorts; p++) begin
        energy_expect_row[p] = energy_row[p];
        for (int unsigned c = 0; c < EnergyRowCces; c++) begin
          int unsigned index;
          index = energy_row[p] * EnergyRowCces + c;
          energy_expect_valid[p][c] = model_valid[!model_half][index];
          energy_expect[p][c] = energy_expect_valid[p][c] ? model_energy[!model_half][index] : 0;
        end
      end

      // Read data of the previous cycle
      if (rd_pending && rd_check) begin
        if (rd_data[Beat6Bits-1:0] !== rd_expect[Beat6Bits-1:0] ||
            (rd_expect_addr[BeatW-1:0] != BeatW'(LastBeat) &&
             rd_data !== rd_expect)) begin
          $fatal(1, "cycle %0d: read of %h gave %h, expected %h", cycle, rd_expect_addr,
                 rd_data, rd_expect);
        end
        words_checked++;
      end
      rd_pending = rd_en;
      if (rd_en) begin
        rd_expect_addr = rd_addr;
        rd_check = (rd_addr[BeatW-1:0] < BeatW'(CceBeats)) &&
            model_valid[!model_half][rd_addr[StoreAddrW-1:BeatW]];
        rd_expect = model_mem[!model_half][rd_addr];
        if (rd_check && rd_addr[BeatW-1:0] == 0) valid_cces_seen++;
      end

      // Accepted beat, then the seal of the same cycle
      xfer_seen <= tvalid && tready;
      model_completed = 1'b0;
      if (tvalid && tready) model_beat();
      model_pending = {model_pending[0], model_completed};
      if (model_sealed) model_age++;
      if (turn_start) begin
        model_age = 0;
        model_rule = sched_rule;
        seal_last_open = model_completed;
        seal_last_cce = tuser;
        if (tvalid && tready && tlast) cov_seal_on_last++;
        if (tvalid && tready && !tlast) cov_seal_mid_beat++;
        if (model_state == PktOpen) begin
          model_errs++;
          cov_seal_cut++;
          model_state = PktDrop;
        end
        model_sealed = 1'b1;
      end
      if (swap) begin
        if (!model_sealed) $fatal(1, "testbench swap without a seal");
        // TLAST in the strobe cycle and the scheduler's swap at its earliest
        if (seal_last_open && model_rule && model_age == SwapAge) begin
          cov_seal_last_swap_earliest++;
          seal_last_check = 1'b1;
          seal_last_half = model_half;
        end
        seal_last_open = 1'b0;
        model_half = !model_half;
        model_valid[model_half] = '0;
        model_sealed = 1'b0;
      end

      if (dut_errs > model_errs || dut_errs < model_errs_hist[1]) begin
        $fatal(1, "cycle %0d: %0d framing errors reported, model has %0d", cycle, dut_errs,
               model_errs);
      end
      model_errs_hist[1] = model_errs_hist[0];
      model_errs_hist[0] = model_errs;
    end
  end

  // Maps and half index after each edge
  always @(negedge clk) begin
    if (!rst_n && (tready !== 1'b0 || framing_err !== 1'b0 || energy_pending !== 1'b0)) begin
      $fatal(1, "TREADY, framing_err or energy_pending_o high in reset");
    end
    if (rst_n) begin
      if (ingest_half !== model_half) begin
        $fatal(1, "cycle %0d: ingest half %b, expected %b", cycle, ingest_half, model_half);
      end
      if (dec_valid !== model_valid[!model_half]) begin
        $fatal(1, "cycle %0d: decode valid map %h, expected %h", cycle, dec_valid,
               model_valid[!model_half]);
      end
    end
  end

  // ------------------------------------------------------------------
  // Resets in mid-traffic and the end of the run
  // ------------------------------------------------------------------

  initial begin
    repeat (ResetHold) @(posedge clk);
    #3 rst_n = 1'b1;
    for (int unsigned k = 0; k < num_resets; k++) begin
      wait (turns_done >= 3 + 6 * k || seq == SeqDone);
      if (seq == SeqDone) break;
      repeat ($urandom_range(2500)) @(posedge clk);

      // Asynchronous assertion and release, both away from the clock edges. Every other
      // reset waits for a packet part-way in.
      #2;
      for (int unsigned w = 0; k % 2 == 0 && w < 2000 && model_state != PktOpen; w++) begin
        @(posedge clk);
        #2;
      end
      if (model_state == PktOpen) cov_reset_mid_packet++;
      if (energy_pending) cov_pending_at_reset++;
      rst_n = 1'b0;
      cov_resets++;
      repeat (ResetHold) @(posedge clk);
      #3 rst_n = 1'b1;
    end
    wait (seq == SeqDone);
    repeat (4) @(posedge clk);

    $display("turns %0d, resets %0d, words checked %0d, valid CCEs read %0d", turns_done,
             cov_resets, words_checked, valid_cces_seen);
    $display("framing errors %0d: early TLAST %0d, no TLAST %0d, TUSER change %0d, seal cut %0d",
             model_errs, cov_early_last, cov_no_last, cov_tuser_change, cov_seal_cut);
    $display("seal on a TLAST beat %0d, seal on an inner beat %0d, first-cycle beats %0d",
             cov_seal_on_last, cov_seal_mid_beat, cov_first_cycle_xfer);
    $display("energies read %0d, valid by half %0d and %0d, invalid %0d, with beat-6 garbage %0d",
             energies_checked, cov_half_checked[0], cov_half_checked[1], cov_invalid_checked,
             cov_garbage_checked);
    $display("valid energies by content: random %0d, -32 %0d, 31 %0d, zero %0d, -31 %0d, mixed %0d",
             cov_kind_checked[DataRandom], cov_kind_checked[DataMinus32],
             cov_kind_checked[DataPlus31], cov_kind_checked[DataZero],
             cov_kind_checked[DataMinus31], cov_kind_checked[DataMixed]);
    $display("TLAST at the seal with the earliest swap %0d (read back %0d), swaps held %0d",
             cov_seal_last_swap_earliest, cov_seal_last_checked, cov_swap_held);
    $display("resets in mid-packet %0d, with an energy write pending %0d", cov_reset_mid_packet,
             cov_pending_at_reset);
    if (dut_errs != model_errs) $fatal(1, "framing errors %0d, expected %0d", dut_errs, model_errs);
    if (words_checked < 1000 || valid_cces_seen < 100) $fatal(1, "too little was checked");
    if (cov_early_last == 0 || cov_no_last == 0 || cov_tuser_change == 0 || cov_seal_cut == 0 ||
        cov_seal_on_last == 0 || cov_seal_mid_beat == 0 || cov_stalled_sealed == 0) begin
      $fatal(1, "a stimulus case was never reached");
    end
    if (cov_resets != num_resets || (num_resets != 0 && cov_first_cycle_xfer == 0)) begin
      $fatal(1, "resets %0d of %0d, first-cycle beats %0d", cov_resets, num_resets,
             cov_first_cycle_xfer);
    end
    foreach (cov_kind_checked[k]) begin
      if (cov_kind_checked[k] == 0) $fatal(1, "no valid energy read for content %0d", k);
    end
    if (cov_half_checked[0] == 0 || cov_half_checked[1] == 0 || cov_invalid_checked == 0 ||
        cov_garbage_checked == 0 || cov_seal_last_checked == 0 || cov_swap_held == 0) begin
      $fatal(1, "an energy case was never reached");
    end
    if (num_resets != 0 && cov_reset_mid_packet == 0) $fatal(1, "no reset in mid-packet");
    $display("TEST PASSED");
    $finish;
  end

endmodule
