// Unit testbench of the slot scheduler
`timescale 1ns / 1ps

module tb_sched;
  import hnd_pkg::*;

  localparam int unsigned NumEngines = 2;
  localparam int NoJob = -1;

  // Completion bound of the proof, for one entry of one size and the waits that the scheduler
  // harness is bound with in this testbench (the defaults of retire_wait, stat_wait, job_wait
  // and idle_wait). A run may allow larger tables (fair_count and fair_sizes) and other waits,
  // and every slot also gets its own bound from its table (slot_exp::bound).
  localparam int unsigned ProofRetireWait = 2;
  localparam int unsigned ProofStatWait = 1;
  localparam int unsigned ProofJobWait = 1;
  localparam int unsigned ProofIdleWait = 1;
  localparam int unsigned SlotBound = 26;
  // Slot ends inside a fair window that a run with fair slots must reach
  localparam int FairEndsMin = 50;

  // Job states in the downstream model
  localparam int StWait = 0;
  localparam int StOffer = 1;
  localparam int StHanded = 2;
  localparam int StRetired = 3;
  localparam int StDropped = 4;

  // ------------------------------------------------------------------
  // Expected state of one slot
  // ------------------------------------------------------------------
  class slot_exp;
    int                    num;
    int                    count;
    bank_t                 tbl;
    logic          [255:0] map;
    bit                    turn_hit;
    longint                turn_cycle;
    bit                    quiet;
    bit                    modeled;
    bit                    fair;
    bit                    worst;
    bit                    swapped;

    // Screen: enable sampled at the turn, thresholds and class bounds, decode-half energies
    bit                    screen;
    screen_file_t          thresh;
    mstop_bounds_t         bounds;
    int                    energy                [256];
    bit                    job_screened[int];
    int                    key_screen[int];
    int                    n_screened;
    bit                    enable_changed;
    bit                    cut_in_walk;

    // Bucket pass as seen at the ports: the first cycle STATUS.WALKING is low after the walk,
    // and the strobe that hit the slot
    bit                    walk_seen;
    longint                walk_end;
    longint                cut_cycle;

    // Walk model
    int                    reason                [ 64];
    bit                    missing               [ 64];
    int                    size_key              [ 64] [4];
    bit                    size_full             [ 64] [4];
    int                    job_keys              [  $];
    int                    job_index[int];
    int                    job_prio[int];
    int                    job_owner[int];
    int                    job_store[int];
    bit                    job_dci[int];
    bit                    job_pbch[int];
    int                    merged_upto           [ 65];
    int                    overrun_upto          [ 65];
    int                    requests;
    int                    walk_cycles;
    int                    order                 [  $];

    // Dispatch and job outcome by key
    int                    next_dispatch;
    int                    key_state[int];
    int                    key_outcome[int];
    bit                    key_lost[int];
    int                    key_outcome_pbch[int];
    bit                    key_lost_pbch[int];
    int                    idx_key[int];
    longint                first_dispatch;
    longint                first_offer;

    // Records
    int                    next_rec;
    int                    boundary;
    int                    ext_retires;
    int                    ext_escalated;
    int                    overruns;
    int                    cnt_detected;
    int                    cnt_early;
    int                    cnt_dropped;
    int                    cnt_invalid;
    int                    cnt_missing;

    function new(int n, int c, bank_t t);
      num = n;
      count = c;
      tbl = t;
      map = '1;
      turn_hit = 0;
      modeled = 0;
      fair = 0;
      worst = 0;
      swapped = 0;
      next_dispatch = 0;
      first_dispatch = -1;
      first_offer = -1;
      next_rec = 0;
      boundary = -1;
      ext_retires = 0;
      ext_escalated = 0;
      overruns = 0;
      cnt_detected = 0;
      cnt_early = 0;
      cnt_dropped = 0;
      cnt_invalid = 0;
      cnt_missing = 0;
      screen = 0;
      thresh = '0;
      bounds = '0;
      foreach (energy[i]) energy[i] = 0;
      n_screened = 0;
      enable_changed = 0;
      cut_in_walk = 0;
      walk_seen = 0;
      walk_end = -1;
      cut_cycle = -1;
    endfunction

    // Payload-size class: the number of class bounds at or below K
    function int size_class(int k);
      int n;
      n = 0;
      for (int b = 0; b < 3; b++) if (k >= int'(bounds[b])) n++;
      return n;
    endfunction

    function int job_energy(int key);
      int sum;
      sum = 0;
      for (int i = 0; i < (1 << key_al(key)); i++) sum += energy[job_store[key]+i];
      return sum;
    endfunction

    function int job_limit(int key);
      int t;
      t = int'(thresh[4*key_al(key)+size_class((key&255)+24)]);
      return t * (1 << key_al(key));
    endfunction

    static function int key_of(int carrier, int first, int al, int a);
      return (carrier << 19) | (first << 11) | (al << 8) | a;
    endfunction

    static function int key_al(int key);
      return (key >> 8) & 7;
    endfunction

    // Size positions an entry decodes: its mask, or position 0 alone for PBCH
    static function logic [3:0] selected(entry_t en);
      return (en.kind == KindPbch) ? 4'b0001 : en.size_mask;
    endfunction

    // Walk every entry from the rules, in tbl and size order
    function void model();
      int made;
      int merged;
      int overrun;
      int keymap  [int];
      if (modeled) return;
      modeled = 1;
      made = 0;
      merged = 0;
      overrun = 0;
      requests = 0;
      walk_cycles = 0;
      merged_upto[0] = 0;
      overrun_upto[0] = 0;
      for (int e = 0; e < count; e++) begin
        entry_t   en;
        carrier_t c;
        int       r;
        bit       al_ok;
        int       cces;
        int       base;
        en = tbl.entry[e];
        c = tbl.carrier[en.carrier];
        r = 0;
        al_ok = en.al <= 4;
        cces = al_ok ? (1 << en.al) : 0;
        base = int'(c.cce_base);
        if (!al_ok) r |= 1;
        if (en.kind == KindPbch) begin
          if (en.al != 3 || en.size_mask != 0) r |= 32;
        end else if (en.size_mask == 0) begin
          r |= 2;
        end
        for (int p = 0; p < 4; p++) begin
          size_key[e][p]  = NoJob;
          size_full[e][p] = 0;
          if (en.size_mask[p] && en.kind == KindPdcch) begin
            int a;
            a = int'(c.size_a[p]);
            if (a < 12 || a > 140) r |= 4;
            if (al_ok && a + 24 > 108 * cces) r |= 8;
          end
        end
        if (al_ok && (int'(en.first_cce) + cces > int'(c.cce_count)
                      || base + int'(en.first_cce) + cces > 256)) begin
          r |= 16;
        end
        reason[e]  = r;
        missing[e] = 0;
        if (r == 0) begin
          for (int i = 0; i < cces; i++) begin
            if (!map[base+int'(en.first_cce)+i]) missing[e] = 1;
          end
        end
        // One walk request per selected size, or one placeholder for an entry without a job
        walk_cycles += (r == 0 && !missing[e]) ? $countones(selected(en)) : 1;
        if (r == 0 && !missing[e]) begin
          for (int p = 0; p < 4; p++) begin
            if (selected(en) [p]) begin
              int key;
              int a;
              requests++;
              a   = (en.kind == KindPbch) ? 32 : int'(c.size_a[p]);
              key = key_of(en.carrier, en.first_cce, en.al, a);
              if (keymap.exists(key)) begin
                size_key[e][p] = key;
                merged++;
                if (int'(en.prio) < job_prio[key]) job_prio[key] = en.prio;
                if (en.kind == KindPbch) job_pbch[key] = 1;
                else job_dci[key] = 1;
              end else if (made < NumJobs) begin
                keymap[key] = made;
                job_index[key] = made;
                made++;
                job_keys.push_back(key);
                job_prio[key]  = en.prio;
                job_owner[key] = e;
                job_store[key] = (base + int'(en.first_cce)) & 255;
                job_dci[key]   = en.kind == KindPdcch;
                job_pbch[key]  = en.kind == KindPbch;
                size_key[e][p] = key;
              end else begin
                size_full[e][p] = 1;
                overrun++;
              end
            end
          end
        end
        merged_upto[e+1]  = merged;
        overrun_upto[e+1] = overrun;
      end
      // Screen verdicts
      foreach (job_keys[i]) begin
        job_screened[job_keys[i]] = screen && job_energy(job_keys[i]) < job_limit(job_keys[i]);
      end
      // Dispatch order of the jobs not screened: priority, then AL16 down to AL1, then creation
      for (int pr = 0; pr < 4; pr++) begin
        for (int al = 4; al >= 0; al--) begin
          foreach (job_keys[i]) begin
            if (job_screened[job_keys[i]]) continue;
            if (job_prio[job_keys[i]] == pr && key_al(job_keys[i]) == al) begin
              order.push_back(job_keys[i]);
            end
          end
        end
      end
    endfunction

    // The bucket pass starts in the first cycle with STATUS.WALKING low and takes two jobs a
    // cycle in creation order, and a screened job enters the retire register a cycle after
    // its step. So job i is retired as screened only if the strobe comes after cycle
    // walk_end + i/2 + 1, and otherwise the drop scan takes it.
    function bit screen_retires(int key);
      if (walk_end < 0) return 0;
      if (!turn_hit) return 1;
      return cut_cycle > walk_end + longint'(job_index[key] / 2) + 1;
    endfunction

    // Completion bound in a fair window with the given waits: the turn and the walk start, one
    // walk request a cycle, the job table, link and screen stages, the bucket pass at two jobs a
    // cycle, one dispatch per job, the last retire, and one record per entry and the slot end.
    // A strobe while the slot is outstanding adds the drop scan, one cycle per job, and the
    // retires that hold it up.
    function int bound(int idle_wait, int job_wait, int retire_wait, int stat_wait);
      int jobs;
      int n;
      model();
      jobs = job_keys.size();
      n = 14 + idle_wait + walk_cycles + int'(screen) + (jobs + 1) / 2
          + order.size() * (1 + job_wait) + retire_wait + (count + 1) * (1 + stat_wait);
      if (turn_hit) n += jobs + retire_wait - 2;
      return n;
    endfunction
  endclass

  // One job seen by the fake downstream
  class djob;
    int      idx;
    int      key;
    slot_exp slot;
    int      state;
    longint  ready_at;
    longint  offer_end;
    longint  retire_at;
    int      outcome;
    bit      lost;
    int      outcome_pbch;
    bit      lost_pbch;
    longint  disp_cycle;
    longint  ret_cycle;
    bit      fair;
  endclass

  // ------------------------------------------------------------------
  // DUT
  // ------------------------------------------------------------------
  logic                                                clk;
  logic                                                rst_n;
  logic                                                slot_strobe;
  logic                                                enable;
  bank_t                                               bank;
  logic                                                turn_start;
  logic                                                swap;
  logic                                                abort;
  logic          [    CcesPerHalf-1:0]                 dec_valid;
  logic                                                rcv_idle;
  logic                                                job_valid;
  logic                                                job_ready;
  job_t                                                job;
  logic          [     NumEngines-1:0]                 res_valid;
  logic          [     NumEngines-1:0][      JobW-1:0] res_job;
  logic                                                retire_valid;
  retire_t                                             retire;
  logic                                                stat_valid;
  logic                                                stat_ready;
  stat_req_t                                           stat;
  logic          [       SlotNumW-1:0]                 slot_count;
  logic                                                turn_active;
  logic                                                walking;
  logic                                                in_flight;
  logic                                                slot_stats_valid;
  slot_stats_t                                         slot_stats;
  logic                                                evt_strobe_err;
  logic                                                evt_slot_lost;
  logic                                                evt_overrun;
  logic                                                screen_enable;
  screen_file_t                                        screen_thresh;
  mstop_bounds_t                                       mstop_bounds;
  logic          [EnergyReadPorts-1:0][EnergyRowW-1:0] energy_row;
  energy_row_t   [EnergyReadPorts-1:0]                 energy;
  logic                                                energy_pending;
  logic          [    CcesPerHalf-1:0][   EnergyW-1:0] energy_store;

  // Energies of the decode half, registered like the store: a row answers the cycle
  // after its address
  always_ff @(posedge clk) begin
    for (int p = 0; p < EnergyReadPorts; p++) begin
      for (int i = 0; i < EnergyRowCces; i++) begin
        energy[p][i] <= energy_store[int'(energy_row[p])*EnergyRowCces+i];
      end
    end
  end

  hnd_sched #(
      .NumEngines(NumEngines)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .slot_strobe_i     (slot_strobe),
      .enable_i          (enable),
      .bank_i            (bank),
      .turn_start_o      (turn_start),
      .swap_o            (swap),
      .abort_o           (abort),
      .dec_valid_i       (dec_valid),
      .rcv_idle_i        (rcv_idle),
      .screen_enable_i   (screen_enable),
      .screen_thresh_i   (screen_thresh),
      .mstop_bounds_i    (mstop_bounds),
      .energy_row_o      (energy_row),
      .energy_i          (energy),
      .energy_pending_i  (energy_pending),
      .job_valid_o       (job_valid),
      .job_ready_i       (job_ready),
      .job_o             (job),
      .res_valid_i       (res_valid),
      .res_job_i         (res_job),
      .retire_valid_i    (retire_valid),
      .retire_i          (retire),
      .stat_valid_o      (stat_valid),
      .stat_ready_i      (stat_ready),
      .stat_o            (stat),
      .slot_count_o      (slot_count),
      .turn_active_o     (turn_active),
      .walking_o         (walking),
      .in_flight_o       (in_flight),
      .slot_stats_valid_o(slot_stats_valid),
      .slot_stats_o      (slot_stats),
      .evt_strobe_err_o  (evt_strobe_err),
      .evt_slot_lost_o   (evt_slot_lost),
      .evt_overrun_o     (evt_overrun)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ------------------------------------------------------------------
  // Fair windows at the ports
  // ------------------------------------------------------------------
  // A slot is in a fair window from the cycle it reaches the head of the queue for as long as
  // every wait stays within the limits above, the tables stay within fair_count entries of
  // fair_sizes sizes, and the engines hold and retire only jobs of their own. The window and the
  // head age follow the scheduler harness cycle by cycle, so the bound is also checked where
  // the harness is not bound.
  //
  // The slot must also have been committed with at most fair_count entries. Its count is taken at
  // the push, before the window starts, so a large slot that a later turn closed can reach the
  // head while the bank already holds a fair table. The proof never sees such a slot, and its
  // not-walked records alone can take longer than the bound.
  int                        fair_count;
  int                        fair_sizes;
  int                        retire_wait;
  int                        stat_wait;
  int                        job_wait;
  int                        idle_wait;
  logic                      end_token;
  logic        [NumJobs-1:0] offered_now;
  logic        [NumJobs-1:0] engine_owned;
  logic                      fair_now;
  logic                      contract_ok;
  logic        [NumJobs-1:0] owned_dispatched_q;
  logic        [NumJobs-1:0] owned_retired_q;
  logic        [NumJobs-1:0] owned_offered_q;
  logic        [NumJobs-1:0] owned_dead_q;
  int unsigned               job_age_q          [          NumJobs];
  int unsigned               stat_wait_q;
  int unsigned               job_wait_q;
  int unsigned               idle_wait_q;
  logic                      turn_q;
  int                        queue_fill_q;
  int unsigned               queue_count_q      [ClosedSlotDepth+1];
  logic                      swap_ready;
  int                        queue_rd_q;
  int                        queue_wr_q;
  int unsigned               head_age_q;
  logic                      fair_window_q;
  logic                      fair_window;

  assign end_token = stat_valid && stat_ready && stat.kind == StatSlotEnd;
  assign swap_ready = rcv_idle && !energy_pending;
  assign fair_window = fair_window_q && queue_fill_q > 0 && queue_count_q[queue_rd_q] <= fair_count;
  assign engine_owned = owned_dispatched_q & ~owned_retired_q & ~owned_dead_q;

  always_comb begin
    offered_now = '0;
    for (int e = 0; e < NumEngines; e++) begin
      if (res_valid[e]) offered_now[res_job[e]] = 1'b1;
    end
  end

  always_comb begin
    fair_now = (stat_wait_q < stat_wait || stat_ready) && (job_wait_q < job_wait || job_ready)
        && (idle_wait_q < idle_wait || swap_ready) && int'(bank.count) <= fair_count;
    for (int j = 0; j < NumJobs; j++) begin
      if (job_age_q[j] > retire_wait) fair_now = 1'b0;
    end
    for (int e = 0; e < fair_count && e < TableDepth; e++) begin
      if ($countones(bank.entry[e].size_mask) > fair_sizes) fair_now = 1'b0;
    end
    contract_ok = !retire_valid || (engine_owned[retire.job] && owned_offered_q[retire.job]);
    for (int e = 0; e < NumEngines; e++) begin
      if (res_valid[e] && !engine_owned[res_job[e]]) contract_ok = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_dispatched_q <= '0;
      owned_retired_q    <= '0;
      owned_offered_q    <= '0;
      owned_dead_q       <= '0;
      for (int j = 0; j < NumJobs; j++) job_age_q[j] <= 0;
      stat_wait_q   <= 0;
      job_wait_q    <= 0;
      idle_wait_q   <= 0;
      turn_q        <= 1'b0;
      queue_fill_q  <= 0;
      queue_rd_q    <= 0;
      queue_wr_q    <= 0;
      head_age_q    <= 0;
      fair_window_q <= 1'b1;
    end else begin
      // Jobs of the decoding slot
      if (end_token) begin
        owned_dispatched_q <= '0;
        owned_retired_q    <= '0;
        owned_offered_q    <= '0;
        owned_dead_q       <= '0;
      end else begin
        if (job_valid && job_ready) owned_dispatched_q[job.job] <= 1'b1;
        if (retire_valid) owned_retired_q[retire.job] <= 1'b1;
        owned_offered_q <= owned_offered_q | offered_now;
        // The engines drop at the abort every job that has offered no result
        if (abort) owned_dead_q <= owned_dead_q | (engine_owned & ~owned_offered_q & ~offered_now);
      end
      for (int j = 0; j < NumJobs; j++) job_age_q[j] <= engine_owned[j] ? job_age_q[j] + 1 : 0;

      // Waits
      stat_wait_q <= (stat_valid && !stat_ready) ? stat_wait_q + 1 : 0;
      job_wait_q <= (job_valid && !job_ready) ? job_wait_q + 1 : 0;
      idle_wait_q <= (turn_active && !swap_ready) ? idle_wait_q + 1 : 0;

      // Head of the slot queue, pushed one cycle after a turn unless the slot is lost
      turn_q <= turn_start;
      queue_fill_q <= queue_fill_q + int'(turn_q && !evt_slot_lost) - int'(end_token);
      if (turn_q && !evt_slot_lost) begin
        queue_count_q[queue_wr_q] <= (int'(bank.count) > TableDepth) ? TableDepth : int'(bank.count);
        queue_wr_q <= (queue_wr_q + 1) % (ClosedSlotDepth + 1);
      end
      if (end_token) queue_rd_q <= (queue_rd_q + 1) % (ClosedSlotDepth + 1);
      if (end_token || queue_fill_q == 0) begin
        head_age_q    <= 0;
        fair_window_q <= 1'b1;
      end else begin
        head_age_q <= head_age_q + 1;
        if (!fair_now || !contract_ok) fair_window_q <= 1'b0;
      end
    end
  end

  c_slot_bound_table :
  cover property (@(posedge clk) disable iff (!rst_n)
      fair_window && end_token && queue_count_q[queue_rd_q] > 1);

  // ------------------------------------------------------------------
  // Testbench state
  // ------------------------------------------------------------------
  int                seed;
  int                turns_wanted;
  int                resets_wanted;
  longint            max_cycles;
  longint            now;

  slot_exp           dec_slot;
  slot_exp           waiting                [         $];
  slot_exp           last_pushed;
  slot_exp           overrun_owner;
  djob               jobs                   [         $];
  djob               engine_job             [NumEngines];

  // Turn tracking
  bit                tb_turn_active;
  longint            turn_cycle;
  bit                push_due;
  bit                abort_due;
  bit                abort_expected;
  int                tb_slot_count;

  // Pending input changes
  bit                bank_due;
  bank_t             bank_next;
  bit                map_due;
  logic      [255:0] map_next;

  // Director
  int                turns_done;
  longint            strobe_at;
  int                strobe_mode;
  bit                wait_idle;
  bit                wait_walk;
  bit                wait_pass;
  bit                wait_last;
  bit                wait_dispatch;
  bit                wait_offer;
  longint            idle_since;
  longint            stall_until;
  int                stat_ready_pct;
  int                job_ready_pct;
  int                retire_pct;
  int                full_table_pct;
  int                fair_pct;
  int                fair_worst_pct;
  bit                next_fair;
  bit                turn_fair;
  longint            reset_at               [         $];
  int                reset_left;
  bit                draining;
  int                drained_cycles;

  // Previous-cycle samples for handshake checks
  bit                prev_job_hold;
  job_t              prev_job;
  bit                prev_stat_hold;
  stat_req_t         prev_stat;

  // Counters
  int                n_records;
  int                n_not_walked;
  int                n_ends;
  int                n_dispatch;
  int                n_retire;
  int                n_retire_escalated;
  int                n_slots_escalated;
  int                n_aborts;
  int                n_lost;
  int                n_strobe_err;
  int                n_pbch_jobs;
  int                n_both_kinds;
  int                n_pbch_records;
  int                n_pbch_invalid;
  int                n_overrun;
  int                n_full_slots;
  int                n_cut_walks;
  int                n_resets;
  int                n_kept;
  int                n_withdrawn;
  int                n_retire_at_abort;
  int                n_empty;
  int                n_closed;
  int                max_live;
  longint            lat_min;
  longint            lat_max;
  int                lat_n;
  longint            lat_full_min;
  longint            lat_full_max;
  int                lat_full_n;
  longint            last_progress;
  int                n_fair_pushed;
  int                n_fair_ends;
  int                n_fair_own_ends;
  int                n_fair_decoded;
  longint            fair_age_min;
  longint            fair_age_max;
  int                n_bound_ends;
  int                n_bound_tables;
  int                n_bound_merged;
  int                n_bound_pbch;
  int                n_bound_screened;
  int                n_bound_hit;
  int                n_bound_full;
  int                n_bound_worst;
  int                bound_slack_min;
  int                bound_slack_max;
  longint            bound_tight_age;
  int                bound_tight_limit;
  int                bound_tight_slot;
  int                bound_hit_slack_min;
  int                bound_worst_slack_min;

  // Screen stimulus and coverage
  int                screen_pct;
  int                pass_cut_pct;
  int                last_cut_pct;
  int                n_last_cuts;
  int                n_fair_dispatched_drops;
  string             first_screen;
  int                pending_left;
  bit                turn_screen;
  longint            first_lat;
  bit                first_on;
  int                n_screened_jobs;
  int                n_unscreened_on;
  int                n_two_rows;
  int                n_last_cce;
  int                n_level_on             [         5];
  int                n_equal;
  int                n_zero_thresh;
  int                n_screen_merged;
  int                n_screen_both_kinds;
  int                n_screen_cut;
  int                n_screen_inflight;
  int                n_screen_pass_cut;
  int                n_enable_changed;
  int                n_pending_delays;
  int                n_screen_slots;
  int                n_all_screened_entries;
  int                n_early_with_screened;
  int                n_level_screened       [         5];
  int                n_level_kept           [         5];
  int                n_two_rows_screened;
  int                n_two_rows_kept;
  int                n_second_row_decides;
  int                n_last_cce_decides;
  int                n_equal_nonzero;
  int                n_one_short;
  int                n_energy_wide;
  int                n_limit_wide;
  int                n_walk_cut_screened;
  longint            pass_aim;
  int                n_pass_strobes;
  int                n_pass_split;
  bit                strobe_in_pass;

  c_strobe_in_pass :
  cover property (@(posedge clk) disable iff (!rst_n) strobe_in_pass);

  function automatic int urand(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom % 100) < pct;
  endfunction

  // ------------------------------------------------------------------
  // Stimulus: tables and valid maps
  // ------------------------------------------------------------------
  function automatic bank_t random_bank(bit force_full);
    bank_t b;
    bit    full;
    b = '0;
    full = force_full || chance(full_table_pct);
    if (full) begin
      // Every entry with 4 distinct valid sizes and distinct CCE sets fills the job table
      b.count = TableCountW'(TableDepth);
      for (int c = 0; c < 4; c++) begin
        b.carrier[c].cce_base  = '0;
        b.carrier[c].cce_count = 9'(256);
        for (int p = 0; p < 4; p++) b.carrier[c].size_a[p] = 8'(12 + 10 * p + c);
        for (int r = 0; r < 8; r++) b.carrier[c].rnti[r] = 16'($urandom);
        b.carrier[c].rnti_valid = 8'($urandom);
      end
      for (int e = 0; e < TableDepth; e++) begin
        b.entry[e].carrier = 2'(e % 4);
        b.entry[e].al = 3'(urand(0, 4));
        b.entry[e].first_cce = 8'(e * 2);
        b.entry[e].size_mask = 4'hF;
        b.entry[e].prio = 2'($urandom);
      end
      return b;
    end
    case (urand(
        0, 9
    ))
      0: b.count = '0;
      1, 2, 3: b.count = TableCountW'(TableDepth);
      default: b.count = TableCountW'(urand(1, TableDepth - 1));
    endcase
    for (int c = 0; c < 4; c++) begin
      int base;
      base = chance(50) ? 0 : urand(0, 200);
      b.carrier[c].cce_base = 8'(base);
      b.carrier[c].cce_count = chance(10) ? 9'(urand(0, 20)) : 9'(urand(16, 256 - base));
      if (chance(5)) b.carrier[c].cce_count = 9'(256);
      for (int p = 0; p < 4; p++) begin
        int a;
        case (urand(
            0, 19
        ))
          0: a = urand(0, 11);
          1: a = urand(141, 255);
          2, 3: a = urand(85, 140);
          default: a = urand(12, 84);
        endcase
        b.carrier[c].size_a[p] = 8'(a);
      end
      // Equal sizes within one carrier
      if (chance(30)) b.carrier[c].size_a[urand(0, 3)] = b.carrier[c].size_a[urand(0, 3)];
      for (int r = 0; r < 8; r++) b.carrier[c].rnti[r] = 16'($urandom);
      b.carrier[c].rnti_valid = 8'($urandom);
    end
    for (int e = 0; e < TableDepth; e++) begin
      int al;
      al = chance(4) ? urand(5, 7) : urand(0, 4);
      b.entry[e].al = 3'(al);
      b.entry[e].carrier = 2'($urandom);
      if (al <= 4 && chance(85)) begin
        b.entry[e].first_cce = 8'((1 << al) * urand(0, 5));
      end else begin
        b.entry[e].first_cce = 8'($urandom);
      end
      b.entry[e].size_mask = chance(4) ? 4'h0 : 4'(urand(1, 15));
      b.entry[e].prio = 2'($urandom);
    end
    // An entry whose CCE set ends at the last CCE of the store, mostly one that the slot walks
    if (chance(50)) begin
      int e;
      int c;
      int cces;
      int base;
      e = (b.count > 0 && chance(80)) ? urand(0, int'(b.count) - 1) : urand(0, TableDepth - 1);
      c = int'(b.entry[e].carrier);
      b.entry[e].al = 3'(urand(0, 4));
      cces = 1 << b.entry[e].al;
      base = urand(0, 256 - cces);
      b.carrier[c].cce_base = 8'(base);
      b.carrier[c].cce_count = 9'(256 - base);
      b.entry[e].first_cce = 8'(256 - base - cces);
      b.entry[e].size_mask = 4'(urand(1, 15));
      for (int p = 0; p < 4; p++) begin
        b.carrier[c].size_a[p] = 8'(urand(12, (108 * cces - 24 < 140) ? 108 * cces - 24 : 140));
      end
    end
    // PBCH entries, most of them well formed and some over the CCEs of an AL8 DCI entry
    for (int e = 0; e < TableDepth; e++) begin
      if (!chance(15)) continue;
      b.entry[e].kind = KindPbch;
      if (chance(80)) begin
        b.entry[e].al = 3'(PbchAl);
        b.entry[e].size_mask = '0;
        if (b.entry[e].first_cce[2:0] != 0 && chance(70)) b.entry[e].first_cce[2:0] = '0;
      end
      if (chance(50)) begin
        int other;
        other = urand(0, TableDepth - 1);
        if (b.entry[other].kind == KindPdcch && b.entry[other].size_mask != 0) begin
          b.entry[other].al = 3'(PbchAl);
          b.entry[other].carrier = b.entry[e].carrier;
          b.entry[other].first_cce = b.entry[e].first_cce;
          for (int p = 0; p < 4; p++) begin
            if (b.entry[other].size_mask[p] && chance(50))
              b.carrier[b.entry[e].carrier].size_a[p] = 8'(PbchA);
          end
        end
      end
    end
    return b;
  endfunction

  // A table within the fair environment. With the limits of the proof, mostly of entries that
  // make a job. Larger limits take the random tables of the other turns, cut to the limits.
  function automatic bank_t fair_bank();
    bank_t b;
    if (fair_count > 1 || fair_sizes > 1) begin
      b = random_bank(chance(full_table_pct));
      if (int'(b.count) > fair_count) b.count = TableCountW'(fair_count);
      for (int e = 0; e < TableDepth; e++) begin
        while ($countones(b.entry[e].size_mask) > fair_sizes) begin
          b.entry[e].size_mask[urand(0, 3)] = 1'b0;
        end
      end
      return b;
    end
    b = random_bank(0);
    b.count = chance(10) ? TableCountW'(urand(0, fair_count - 1)) : TableCountW'(fair_count);
    for (int e = 0; e < fair_count; e++) begin
      int c;
      int cces;
      int room;
      b.entry[e].size_mask = '0;
      b.entry[e].kind = KindPdcch;
      if (!chance(4)) begin
        for (int n = urand(1, fair_sizes); n > 0; n--) b.entry[e].size_mask[urand(0, 3)] = 1'b1;
      end
      if (chance(10)) continue;
      c = int'(b.entry[e].carrier);
      b.entry[e].al = 3'(urand(0, 4));
      cces = 1 << b.entry[e].al;
      room = int'(b.carrier[c].cce_count);
      if (256 - int'(b.carrier[c].cce_base) < room) room = 256 - int'(b.carrier[c].cce_base);
      if (room < cces) begin
        b.carrier[c].cce_base = '0;
        b.carrier[c].cce_count = 9'(256);
        room = 256;
      end
      b.entry[e].first_cce = 8'(cces * urand(0, room / cces - 1));
      for (int p = 0; p < 4; p++) begin
        if (b.entry[e].size_mask[p]) begin
          b.carrier[c].size_a[p] = 8'(urand(12, (108 * cces - 24 < 140) ? 108 * cces - 24 : 140));
        end
      end
    end
    return b;
  endfunction

  // Thresholds by (level, class), some of them 0, and class bounds in any order
  task automatic random_screen_config();
    bit none;
    none = chance(10);
    for (int t = 0; t < MstopTables; t++) begin
      case (urand(0, 19))
        0, 1, 2: screen_thresh[t] = '0;
        3: screen_thresh[t] = EnergyW'(4095);
        4: screen_thresh[t] = EnergyW'(urand(3347, 3349));
        5: screen_thresh[t] = EnergyW'(urand(1, 2));
        default: screen_thresh[t] = EnergyW'(urand(1, 700));
      endcase
      if (none) screen_thresh[t] = '0;
    end
    // An AL16 limit past 15 bits
    if (!none && chance(30)) screen_thresh[urand(16, 19)] = EnergyW'(4095);
    for (int b = 0; b < MstopBounds; b++) mstop_bounds[b] = KW'(urand(36, 164));
    if (chance(70)) begin
      mstop_bounds[0] = 8'd56;
      mstop_bounds[1] = 8'd80;
      mstop_bounds[2] = 8'd164;
    end
  endtask

  // True for an entry whose set ends at the last CCE, or with crossing set, one that crosses a
  // row of 16 energies
  function automatic bit edge_set(slot_exp s, int e, bit crossing);
    entry_t en;
    int     first;
    int     last;
    en = s.tbl.entry[e];
    if (en.al > 4) return 0;
    first = int'(s.tbl.carrier[en.carrier].cce_base) + int'(en.first_cce);
    last  = first + (1 << en.al) - 1;
    return last == 255 || (crossing && first / 16 != last / 16);
  endfunction

  // One entry's set given T x AL - deficit in all, from the threshold above 0 of one of its
  // sizes. With edge_pct the set is one that ends at the last CCE of the store or, with
  // crossing_pct, crosses a row.
  function automatic void craft_energy(slot_exp s, int deficit, int edge_pct, int crossing_pct);
    bit prefer_edge;
    bit crossing;
    prefer_edge = chance(edge_pct);
    crossing = chance(crossing_pct);
    for (int tries = 0; tries < 256; tries++) begin
      entry_t   en;
      carrier_t c;
      int       e;
      int       cces;
      int       base;
      int       a;
      int       t;
      int       p;
      e  = urand(0, s.count - 1);
      en = s.tbl.entry[e];
      c  = s.tbl.carrier[en.carrier];
      if (en.al > 4 || (prefer_edge && tries < 192 && !edge_set(s, e, crossing))) continue;
      cces = 1 << en.al;
      base = int'(c.cce_base) + int'(en.first_cce);
      if (base + cces > 256) continue;
      a = 32;
      if (en.kind == KindPdcch) begin
        p = urand(0, 3);
        if (en.size_mask == 0) continue;
        while (!en.size_mask[p]) p = (p + 1) % 4;
        a = int'(c.size_a[p]);
      end
      t = int'(s.thresh[4*int'(en.al)+s.size_class(a+24)]);
      if (t == 0 || t > 3348 || t < deficit) continue;
      // The CCE short of its share is the last one, in the second row where the set has one
      for (int i = 0; i < cces; i++) s.energy[base+i] = t;
      s.energy[base+cces-1] -= deficit;
      return;
    end
  endfunction

  // Energies of a new decode half: empty CCEs near zero, occupied ones up to 108 x 31, and now
  // and then a half that is all full or all empty. Some slots get a job whose energy equals
  // T x AL exactly, and one whose energy falls one short of it.
  function automatic void random_energy(slot_exp s);
    int fill;
    fill = urand(0, 24);
    for (int i = 0; i < 256; i++) begin
      s.energy[i] = chance(45) ? urand(0, 150) : urand(150, 3348);
      if (chance(3)) s.energy[i] = 0;
      if (chance(5)) s.energy[i] = 3348;
      if (fill == 0) s.energy[i] = 3348;
      if (fill == 1) s.energy[i] = 0;
    end
    // An AL16 set at full scale, whose energy takes the top bit of the job sum
    if (chance(s.screen ? 70 : 20)) begin
      for (int e = 0; e < s.count; e++) begin
        entry_t en;
        int     base;
        en   = s.tbl.entry[e];
        base = int'(s.tbl.carrier[en.carrier].cce_base) + int'(en.first_cce);
        if (en.al != 4 || base + 16 > 256) continue;
        for (int i = 0; i < 16; i++) s.energy[base+i] = 3348;
        break;
      end
    end
    // Empty PBCH regions, which may share their job with an AL8 DCI entry
    for (int e = 0; e < s.count; e++) begin
      entry_t en;
      int     base;
      en   = s.tbl.entry[e];
      base = int'(s.tbl.carrier[en.carrier].cce_base) + int'(en.first_cce);
      if (en.kind != KindPbch || en.al != PbchAl || base + 8 > 256 || !chance(70)) continue;
      for (int i = 0; i < 8; i++) s.energy[base+i] = urand(0, 20);
    end
    if (s.count > 0 && s.screen) begin
      if (chance(50)) craft_energy(s, 0, 70, 50);
      if (chance(50)) craft_energy(s, 1, 70, 50);
      if (chance(80)) craft_energy(s, 0, 100, 0);
    end
  endfunction

  function automatic logic [255:0] random_map();
    logic [255:0] m;
    m = '1;
    if (chance(50)) begin
      for (int i = 0; i < 256; i++) begin
        if (chance(3)) m[i] = 1'b0;
      end
    end
    return m;
  endfunction

  // ------------------------------------------------------------------
  // Reference checks
  // ------------------------------------------------------------------
  function automatic stat_req_t expected_record(slot_exp s, int e);
    stat_req_t       r;
    entry_t          en;
    carrier_t        c;
    bit              det;
    bit              drop;
    logic      [3:0] decoded;
    r = '0;
    r.kind = StatRecord;
    r.rec.slot = 16'(s.num);
    r.rec.entry = EntryW'(e);
    en = s.tbl.entry[e];
    c = s.tbl.carrier[en.carrier];
    r.rec.size_mask = en.size_mask;
    r.rec.first_cce = en.first_cce;
    r.rec.al = en.al;
    r.rec.carrier = en.carrier;
    r.rec.prio = en.prio;
    r.rec.kind = en.kind;
    r.rec.reason = invalid_t'(s.reason[e]);
    r.rec.invalid = s.reason[e] != 0;
    r.rec.missing_cce = s.missing[e];
    if (s.reason[e] != 0 || s.missing[e]) begin
      r.rec.outcome = OutNotDetected;
      return r;
    end
    for (int p = 0; p < 4; p++) begin
      if (!slot_exp::selected(en) [p]) continue;
      if (s.size_full[e][p]) begin
        r.rec.size_dropped[p] = 1'b1;
      end else if (s.job_screened[s.size_key[e][p]]) begin
        int key;
        key = s.size_key[e][p];
        if (!s.key_screen.exists(key)) begin
          if (!s.turn_hit && s.walk_end < 0) begin
            $fatal(1, "slot %0d entry %0d: record before the bucket pass reached job %h", s.num,
                   e, key);
          end
          s.key_screen[key] = s.screen_retires(key) ? StRetired : StDropped;
          if (s.key_screen[key] == StRetired) s.n_screened++;
          if (s.cut_in_walk) n_walk_cut_screened++;
        end
        if (s.key_screen[key] == StRetired) r.rec.size_screened[p] = 1'b1;
        else r.rec.size_dropped[p] = 1'b1;
      end else begin
        int key;
        key = s.size_key[e][p];
        if (!s.key_state.exists(key)) begin
          if (!s.turn_hit) begin
            $fatal(1, "slot %0d entry %0d: record before its job %h was dispatched", s.num, e, key);
          end
          r.rec.size_dropped[p] = 1'b1;
        end else begin
          case (s.key_state[key])
            StRetired: begin
              int outcome;
              bit lost;
              outcome = (en.kind == KindPbch) ? s.key_outcome_pbch[key] : s.key_outcome[key];
              lost = (en.kind == KindPbch) ? s.key_lost_pbch[key] : s.key_lost[key];
              case (outcome)
                OutDetected: r.rec.size_detected[p] = 1'b1;
                OutEarlyTerm: r.rec.size_early[p] = 1'b1;
                default: ;
              endcase
              if (lost) r.rec.lost_desc = 1'b1;
            end
            StDropped: r.rec.size_dropped[p] = 1'b1;
            default:
            $fatal(1, "slot %0d entry %0d: record before its job %h retired", s.num, e, key);
          endcase
        end
      end
    end
    det = r.rec.size_detected != '0;
    drop = r.rec.size_dropped != '0;
    // Screened positions count as neither detected nor terminated early
    decoded = slot_exp::selected(en) & ~r.rec.size_screened;
    if (det) r.rec.outcome = OutDetected;
    else if (drop) r.rec.outcome = OutDropped;
    else if (decoded != 0 && r.rec.size_early == decoded) r.rec.outcome = OutEarlyTerm;
    else r.rec.outcome = OutNotDetected;
    if (r.rec.size_screened != 0) begin
      if (decoded == 0) n_all_screened_entries++;
      else if (r.rec.outcome == OutEarlyTerm) n_early_with_screened++;
    end
    return r;
  endfunction

  task automatic check_job(slot_exp s, job_t j);
    int       key;
    entry_t   en;
    carrier_t c;
    s.model();
    if (s.turn_hit) $fatal(1, "slot %0d: dispatch after its turn", s.num);
    if (s.next_dispatch >= s.order.size()) begin
      $fatal(1, "slot %0d: dispatch %0d beyond the %0d jobs", s.num, s.next_dispatch,
             s.order.size());
    end
    key = s.order[s.next_dispatch];
    if (s.job_screened.exists(
            slot_exp::key_of(j.carrier, j.first_cce, j.al, j.a)
        ) && s.job_screened[slot_exp::key_of(
            j.carrier, j.first_cce, j.al, j.a
        )]) begin
      $fatal(1, "slot %0d: screened job %h dispatched", s.num, slot_exp::key_of(
             j.carrier, j.first_cce, j.al, j.a));
    end
    if (slot_exp::key_of(j.carrier, j.first_cce, j.al, j.a) != key) begin
      $fatal(1, "slot %0d: dispatch %0d is key %h, expected %h", s.num, s.next_dispatch,
             slot_exp::key_of(j.carrier, j.first_cce, j.al, j.a), key);
    end
    c = s.tbl.carrier[j.carrier];
    if (int'(j.slot) != s.num) $fatal(1, "job slot %0d, expected %0d", j.slot, s.num);
    if (int'(j.entry) != s.job_owner[key])
      $fatal(1, "job entry %0d, expected %0d", j.entry, s.job_owner[key]);
    if (int'(j.store_cce) != s.job_store[key])
      $fatal(1, "job store_cce %0d, expected %0d", j.store_cce, s.job_store[key]);
    if (int'(j.k) != int'(j.a) + 24) $fatal(1, "job k %0d for a %0d", j.k, j.a);
    if (int'(j.e) != (108 << j.al)) $fatal(1, "job e %0d for al %0d", j.e, j.al);
    if (j.rnti != c.rnti || j.rnti_valid != c.rnti_valid)
      $fatal(1, "job RNTIs differ from the carrier record");
    if (j.dci != s.job_dci[key] || j.pbch != s.job_pbch[key])
      $fatal(
          1,
          "job %h flags dci %0b pbch %0b, expected %0b %0b",
          key,
          j.dci,
          j.pbch,
          s.job_dci[key],
          s.job_pbch[key]
      );
    if (j.dci && j.pbch) n_both_kinds++;
    else if (j.pbch) n_pbch_jobs++;
    if (s.idx_key.exists(int'(j.job))) $fatal(1, "job index %0d dispatched twice", j.job);
    s.idx_key[int'(j.job)] = key;
    s.key_state[key] = StWait;
    s.next_dispatch++;
  endtask

  function automatic int live_jobs();
    int n;
    n = 0;
    foreach (jobs[i]) if (jobs[i].state != StRetired && jobs[i].state != StDropped) n++;
    return n;
  endfunction

  // Jobs that the scheduler counts in flight at the end of cycle t
  function automatic int live_at(longint t);
    int n;
    n = 0;
    foreach (jobs[i]) begin
      if (jobs[i].disp_cycle <= t && !(jobs[i].state == StRetired && jobs[i].ret_cycle < t)) n++;
    end
    return n;
  endfunction

  task automatic model_reset();
    dec_slot = null;
    waiting.delete();
    last_pushed   = null;
    overrun_owner = null;
    jobs.delete();
    for (int e = 0; e < NumEngines; e++) engine_job[e] = null;
    tb_turn_active = 0;
    push_due = 0;
    abort_due = 0;
    tb_slot_count = 0;
    prev_job_hold = 0;
    prev_stat_hold = 0;
    wait_idle = 1;
    wait_walk = 0;
    wait_pass = 0;
    wait_dispatch = 0;
    wait_offer = 0;
    strobe_at = -1;
    idle_since = now;
  endtask

  // ------------------------------------------------------------------
  // Director
  // ------------------------------------------------------------------
  function automatic bit system_idle();
    return dec_slot == null && waiting.size() == 0 && jobs.size() == 0 && !tb_turn_active;
  endfunction

  function automatic bit fair_outstanding();
    if (dec_slot != null && dec_slot.fair) return 1;
    foreach (waiting[i]) if (waiting[i].fair) return 1;
    return 0;
  endfunction

  // No strobe planned yet
  task automatic clear_strobe_plan();
    wait_idle = 0;
    wait_walk = 0;
    wait_pass = 0;
    wait_last = 0;
    wait_dispatch = 0;
    wait_offer = 0;
    strobe_at = -1;
  endtask

  task automatic plan_next_strobe();
    strobe_mode = urand(0, 10);
    clear_strobe_plan();
    case (strobe_mode)
      0, 1: wait_idle = 1;
      2, 8: wait_dispatch = 1;
      9: wait_offer = 1;
      3: strobe_at = now + urand(1, 4);
      4, 10: wait_walk = 1;
      5: strobe_at = now + urand(5, 120);
      6: begin
        // Long status stall with several strobes behind it
        stall_until = now + urand(1500, 3500);
        strobe_at   = now + urand(100, 400);
      end
      default: strobe_at = now + urand(120, 2500);
    endcase
    // A run that asks for it aims some strobes at the bucket pass
    if (pass_cut_pct > 0) begin
      if (chance(pass_cut_pct)) begin
        clear_strobe_plan();
        wait_pass = 1;
      end
    end
    // And some at the last job of a slot, which then leaves no time to the drop scan
    if (last_cut_pct > 0) begin
      if (chance(last_cut_pct)) begin
        clear_strobe_plan();
        wait_last = 1;
      end
    end
    // Keep strobing while the status channel is stalled, to fill the waiting-slot queue
    if (now < stall_until && strobe_mode != 3) begin
      clear_strobe_plan();
      strobe_at = now + urand(200, 600);
    end
  endtask

  // ------------------------------------------------------------------
  // Main loop
  // ------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("turns=%d", turns_wanted)) turns_wanted = 150;
    if (!$value$plusargs("resets=%d", resets_wanted)) resets_wanted = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 3000000;
    if (!$value$plusargs("full=%d", full_table_pct)) full_table_pct = 15;
    if (!$value$plusargs("fair=%d", fair_pct)) fair_pct = 0;
    if (!$value$plusargs("fair_count=%d", fair_count)) fair_count = 1;
    if (!$value$plusargs("fair_sizes=%d", fair_sizes)) fair_sizes = 1;
    if (!$value$plusargs("fair_worst=%d", fair_worst_pct)) fair_worst_pct = 0;
    if (!$value$plusargs("retire_wait=%d", retire_wait)) retire_wait = ProofRetireWait;
    if (!$value$plusargs("stat_wait=%d", stat_wait)) stat_wait = ProofStatWait;
    if (!$value$plusargs("job_wait=%d", job_wait)) job_wait = ProofJobWait;
    if (!$value$plusargs("idle_wait=%d", idle_wait)) idle_wait = ProofIdleWait;
    if (retire_wait < 2 || stat_wait < 1 || job_wait < 1 || idle_wait < 1)
      $fatal(1, "fair waits below what the engine model and the waits need");
    if (!$value$plusargs("screen=%d", screen_pct)) screen_pct = 50;
    if (!$value$plusargs("pass_cut=%d", pass_cut_pct)) pass_cut_pct = 0;
    if (!$value$plusargs("last_cut=%d", last_cut_pct)) last_cut_pct = 0;
    if (!$value$plusargs("first_screen=%s", first_screen)) first_screen = "";
    void'($urandom(seed));
    stat_ready_pct = urand(40, 100);
    job_ready_pct = urand(30, 100);
    retire_pct = urand(20, 80);
    $display("seed %0d: turns %0d, stat ready %0d%%, job ready %0d%%, retire %0d%%", seed,
             turns_wanted, stat_ready_pct, job_ready_pct, retire_pct);
    if (fair_pct > 0) begin
      $display("fair slots %0d%%, up to %0d entries of %0d sizes, %0d%% of them at every wait limit",
               fair_pct, fair_count, fair_sizes, fair_worst_pct);
      $display("fair waits: retire %0d, status %0d, job %0d, swap %0d", retire_wait, stat_wait,
               job_wait, idle_wait);
    end
    $display("screen on at %0d%% of turns", screen_pct);
    if (first_screen != "") $display("first slot screened: %s", first_screen);
    if (pass_cut_pct > 0) $display("strobes aimed at the bucket pass after %0d%% of turns", pass_cut_pct);
    if (last_cut_pct > 0) $display("strobes aimed at the last job after %0d%% of turns", last_cut_pct);

    now = 0;
    n_records = 0;
    n_not_walked = 0;
    n_ends = 0;
    n_dispatch = 0;
    n_retire = 0;
    n_retire_escalated = 0;
    n_slots_escalated = 0;
    n_aborts = 0;
    n_lost = 0;
    n_strobe_err = 0;
    n_pbch_jobs = 0;
    n_both_kinds = 0;
    n_pbch_records = 0;
    n_pbch_invalid = 0;
    n_overrun = 0;
    n_full_slots = 0;
    n_cut_walks = 0;
    n_resets = 0;
    n_kept = 0;
    n_withdrawn = 0;
    n_retire_at_abort = 0;
    n_empty = 0;
    n_closed = 0;
    max_live = 0;
    lat_n = 0;
    lat_full_n = 0;
    lat_min = 0;
    lat_max = 0;
    lat_full_min = 0;
    lat_full_max = 0;
    turns_done = 0;
    stall_until = 0;
    draining = 0;
    drained_cycles = 0;
    last_progress = 0;
    next_fair = 0;
    turn_fair = 0;
    n_fair_pushed = 0;
    n_fair_ends = 0;
    n_fair_own_ends = 0;
    n_fair_decoded = 0;
    fair_age_min = 0;
    fair_age_max = 0;
    n_bound_ends = 0;
    n_bound_tables = 0;
    n_bound_merged = 0;
    n_bound_pbch = 0;
    n_bound_screened = 0;
    n_bound_hit = 0;
    n_bound_full = 0;
    n_bound_worst = 0;
    bound_slack_min = 0;
    bound_slack_max = 0;
    bound_tight_age = 0;
    bound_tight_limit = 0;
    bound_tight_slot = 0;
    bound_hit_slack_min = -1;
    bound_worst_slack_min = -1;
    pending_left = 0;
    turn_screen = 0;
    first_lat = -1;
    n_screened_jobs = 0;
    n_unscreened_on = 0;
    n_two_rows = 0;
    n_last_cce = 0;
    foreach (n_level_on[i]) n_level_on[i] = 0;
    n_equal = 0;
    n_zero_thresh = 0;
    n_screen_merged = 0;
    n_screen_both_kinds = 0;
    n_screen_cut = 0;
    n_screen_inflight = 0;
    n_screen_pass_cut = 0;
    n_last_cuts = 0;
    n_fair_dispatched_drops = 0;
    n_enable_changed = 0;
    n_pending_delays = 0;
    n_screen_slots = 0;
    n_all_screened_entries = 0;
    n_early_with_screened = 0;
    foreach (n_level_screened[i]) n_level_screened[i] = 0;
    foreach (n_level_kept[i]) n_level_kept[i] = 0;
    n_two_rows_screened = 0;
    n_two_rows_kept = 0;
    n_second_row_decides = 0;
    n_last_cce_decides = 0;
    n_equal_nonzero = 0;
    n_one_short = 0;
    n_energy_wide = 0;
    n_limit_wide = 0;
    n_walk_cut_screened = 0;
    n_pass_strobes = 0;
    n_pass_split = 0;
    bank_due = 0;
    map_due = 0;
    reset_left = 0;
    for (int i = 0; i < resets_wanted; i++) reset_at.push_back(longint'(urand(2000, 20000)));
    reset_at.sort();

    rst_n = 1'b0;
    slot_strobe = 1'b0;
    enable = 1'b1;
    bank = '0;
    dec_valid = '0;
    rcv_idle = 1'b1;
    screen_enable = chance(screen_pct);
    energy_pending = 1'b0;
    energy_store = '0;
    random_screen_config();
    job_ready = 1'b0;
    res_valid = '0;
    res_job = '0;
    retire_valid = 1'b0;
    retire = '0;
    stat_ready = 1'b0;
    model_reset();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    forever begin
      @(negedge clk);
      now++;
      if (now > max_cycles) $fatal(1, "watchdog: %0d cycles", now);
      if (dec_slot != null && now - last_progress > 40000 && now > stall_until + 40000) begin
        $fatal(1, "watchdog: no progress since cycle %0d", last_progress);
      end
      drive();
      #1;
      if (rst_n) sample ();
      // Four more idle cycles, so that the checks at the clock edge also see the last slot end
      if (draining && system_idle() && rst_n) begin
        if (drained_cycles == 4) break;
        drained_cycles++;
      end
    end

    finish_test();
  end

  // ------------------------------------------------------------------
  // Drive one cycle
  // ------------------------------------------------------------------
  task automatic drive();
    // Reset in mid-traffic
    if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) begin
        rst_n = 1'b1;
        // Strobe in the first cycle out of reset
        wait_idle = 0;
        strobe_at = now;
      end
    end else if (reset_at.size() > 0 && now >= reset_at[0] && !draining) begin
      void'(reset_at.pop_front());
      rst_n = 1'b0;
      reset_left = urand(1, 4);
      n_resets++;
      model_reset();
    end

    if (bank_due) begin
      bank = bank_next;
      bank_due = 0;
    end
    if (map_due) begin
      dec_valid = map_next;
      map_due   = 0;
    end

    // Engines: offers end in a handoff, free engines take the next ready job
    res_valid = '0;
    for (int e = 0; e < NumEngines; e++) begin
      res_job[e] = JobW'($urandom);
      if (engine_job[e] != null && now > engine_job[e].offer_end) begin
        engine_job[e].state = StHanded;
        engine_job[e].retire_at = engine_job[e].fair ? now : now + urand(0, 90);
        engine_job[e] = null;
      end
      if (engine_job[e] == null) begin
        foreach (jobs[i]) begin
          if (jobs[i].state == StWait && jobs[i].ready_at <= now) begin
            jobs[i].state = StOffer;
            jobs[i].offer_end = jobs[i].fair ? now : now + urand(0, 7);
            engine_job[e] = jobs[i];
            break;
          end
        end
      end
      if (engine_job[e] != null) begin
        res_valid[e] = 1'b1;
        res_job[e]   = JobW'(engine_job[e].idx);
      end
    end

    // Retire in random order, a job of a fair slot at once
    retire_valid = 1'b0;
    retire = '0;
    retire.job = JobW'($urandom);
    begin
      int cand[$];
      foreach (jobs[i]) begin
        if (jobs[i].fair && jobs[i].state == StHanded && jobs[i].retire_at <= now)
          cand.push_back(i);
      end
      if (cand.size() == 0 && rst_n && chance(retire_pct)) begin
        foreach (jobs[i])
        if (jobs[i].state == StHanded && jobs[i].retire_at <= now) cand.push_back(i);
      end
      if (rst_n && cand.size() > 0) begin
        djob d;
        d = jobs[cand[urand(0, cand.size()-1)]];
        d.state = StRetired;
        d.ret_cycle = now;
        retire_valid = 1'b1;
        retire.job = JobW'(d.idx);
        retire.outcome[KindPdcch] = outcome_e'(d.outcome);
        retire.outcome[KindPbch] = outcome_e'(d.outcome_pbch);
        retire.lost_desc[KindPdcch] = d.lost;
        retire.lost_desc[KindPbch] = d.lost_pbch;
        retire.escalated = chance(40);
        if (retire.escalated) begin
          d.slot.ext_escalated++;
          n_retire_escalated++;
        end
        d.slot.key_state[d.key] = StRetired;
        d.slot.key_outcome[d.key] = d.outcome;
        d.slot.key_lost[d.key] = d.lost;
        d.slot.key_outcome_pbch[d.key] = d.outcome_pbch;
        d.slot.key_lost_pbch[d.key] = d.lost_pbch;
        d.slot.ext_retires++;
        n_retire++;
        last_progress = now;
      end
    end
    // Retired jobs leave the model two cycles later
    for (int i = jobs.size() - 1; i >= 0; i--) begin
      if ((jobs[i].state == StRetired && jobs[i].ret_cycle < now - 2) || jobs[i].state == StDropped) begin
        jobs.delete(i);
      end
    end

    job_ready  = chance(job_ready_pct) || draining;
    stat_ready = (now < stall_until) ? 1'b0 : (chance(stat_ready_pct) || draining);
    rcv_idle   = chance(75) || turns_done <= 1;
    // The undisturbed first slot of a fully screened table hands its records at once
    if (first_screen == "all" && dec_slot != null && dec_slot.num == 1 && n_resets == 0)
      stat_ready = 1'b1;

    // An energy write still landing after the turn, and a few stray ones
    if (pending_left > 0) pending_left--;
    energy_pending = (pending_left > 0 || chance(3)) && turns_done > 1;

    // The enable changes in any cycle and counts at the next turn
    if (chance(2)) screen_enable = chance(screen_pct);
    // A fair slot at the head gets every wait cut at its limit, also in a status stall
    if (dec_slot != null && dec_slot.fair) begin
      if (job_wait_q >= job_wait) job_ready = 1'b1;
      if (stat_wait_q >= stat_wait) stat_ready = 1'b1;
      else if (now < stall_until) stat_ready = chance(stat_ready_pct);
      if (idle_wait_q >= idle_wait) begin
        rcv_idle = 1'b1;
        energy_pending = 1'b0;
      end
      // Or at every limit: each offer, record and swap waits as long as it may, the swap from
      // the first cycle it could come
      if (dec_slot.worst) begin
        job_ready = job_wait_q >= job_wait;
        stat_ready = stat_wait_q >= stat_wait;
        rcv_idle = now - turn_cycle < 3 || idle_wait_q >= idle_wait;
        energy_pending = 1'b0;
      end
    end

    // Strobes
    slot_strobe = 1'b0;
    enable = 1'b1;
    if (rst_n && !draining) begin
      bit fire;
      bit cut_offer;
      fire = 0;
      cut_offer = 0;
      if (wait_idle) begin
        if (!system_idle()) idle_since = now;
        else if (now - idle_since > 5) fire = 1;
      end else if (wait_offer) begin
        // Strobe while the first job of the slot is offered and not taken
        if (job_valid && dec_slot != null && dec_slot.first_dispatch < 0
            && !(dec_slot.fair && job_wait_q >= job_wait)) begin
          cut_offer = 1;
          fire = 1;
        end
        if (system_idle() && now - idle_since > 200) fire = 1;
      end else if (wait_dispatch) begin
        if (dec_slot != null && dec_slot.first_dispatch >= 0 && now - dec_slot.first_dispatch > longint'(urand(
                0, 50
            )) && chance(
                3
            ))
          fire = 1;
        if (system_idle() && now - idle_since > 200) fire = 1;
      end else if (wait_pass) begin
        // Strobe in a cycle of the bucket pass drawn when the walk ends, from its first cycle
        // to the one after the last screened retire. A slot without screened jobs gets its
        // strobe after the first dispatch.
        if (dec_slot != null && !dec_slot.turn_hit && dec_slot.walk_seen) begin
          longint pass_cycle;
          pass_cycle = (dec_slot.walk_end >= 0) ? now - dec_slot.walk_end : (walking ? -1 : 0);
          if (pass_cycle == 0) begin
            dec_slot.model();
            pass_aim = urand(0, (dec_slot.job_keys.size() + 1) / 2 + 1);
          end
          if (dec_slot.screen && pass_cycle >= 0 && pass_cycle == pass_aim) fire = 1;
        end
        if (dec_slot != null && dec_slot.first_dispatch >= 0) fire = 1;
        if (system_idle() && now - idle_since > 200) fire = 1;
      end else if (wait_last) begin
        // Strobe while the last job of the slot is offered and not taken
        if (job_valid && dec_slot != null && !dec_slot.turn_hit && dec_slot.first_dispatch >= 0
            && dec_slot.order.size() - dec_slot.next_dispatch == 1
            && !(dec_slot.fair && job_wait_q >= job_wait)) begin
          cut_offer = 1;
          fire = 1;
        end
        if (system_idle() && now - idle_since > 200) fire = 1;
      end else if (wait_walk) begin
        if (walking && chance(5)) fire = 1;
        if (system_idle() && now - idle_since > 200) fire = 1;
      end else if (strobe_at >= 0 && now >= strobe_at) begin
        fire = 1;
      end
      // A turn that commits a larger table waits until every fair slot has ended, so that
      // the active bank stays within the fair environment while such a slot is at the head
      if (!next_fair && fair_outstanding()) fire = 0;
      if (fire) begin
        slot_strobe = 1'b1;
        if (cut_offer) job_ready = 1'b0;
        if (cut_offer && wait_last) n_last_cuts++;
        if (chance(4)) enable = 1'b0;
        // Static thresholds change only while nothing is outstanding
        if (system_idle() && chance(50)) random_screen_config();
        if (chance(40)) pending_left = urand(1, 8);
        // The first slot: a full table screened as the run asks
        if (turns_done == 0 && first_screen != "") begin
          enable = 1'b1;
          screen_enable = 1'b1;
          for (int t = 0; t < MstopTables; t++) screen_thresh[t] = EnergyW'(100 + t);
        end
      end
    end
  endtask

  // ------------------------------------------------------------------
  // Sample one cycle
  // ------------------------------------------------------------------
  task automatic sample ();
    bit exp_turn;
    bit exp_err;

    // Overrun events come one cycle after their cause in the decoding slot
    if (evt_overrun) begin
      if (overrun_owner == null) $fatal(1, "overrun event without a decoding slot");
      overrun_owner.overruns++;
      n_overrun++;
    end

    // Handshake rules
    if (prev_job_hold && (!job_valid || job != prev_job)) begin
      $fatal(1, "job offer dropped or changed before ready");
    end
    if (prev_stat_hold && (!stat_valid || stat != prev_stat)) begin
      $fatal(1, "status offer dropped or changed before ready");
    end

    // Strobe to first offer of a slot that found the scheduler idle
    if (job_valid && dec_slot != null && dec_slot.first_offer < 0) begin
      dec_slot.first_offer = now;
      dec_slot.model();
      if (dec_slot.num == 1 && n_resets == 0 && first_lat < 0)
        first_lat = now - dec_slot.turn_cycle;
      if (dec_slot.quiet && dec_slot.count == TableDepth) begin
        longint lat;
        lat = now - dec_slot.turn_cycle;
        if (dec_slot.requests == NumSizes * TableDepth) begin
          if (lat_full_n == 0 || lat < lat_full_min) lat_full_min = lat;
          if (lat_full_n == 0 || lat > lat_full_max) lat_full_max = lat;
          lat_full_n++;
        end else begin
          if (lat_n == 0 || lat < lat_min) lat_min = lat;
          if (lat_n == 0 || lat > lat_max) lat_max = lat;
          lat_n++;
        end
      end
    end
    // Dispatch
    if (job_valid && job_ready) begin
      djob d;
      if (dec_slot == null) $fatal(1, "dispatch without a decoding slot");
      check_job(dec_slot, job);
      d = new();
      d.idx = int'(job.job);
      d.key = slot_exp::key_of(job.carrier, job.first_cce, job.al, job.a);
      d.slot = dec_slot;
      d.state = StWait;
      d.ready_at = now + urand(1, 40);
      d.disp_cycle = now;
      // An engine of a fair slot takes the job as late as the retire wait allows, offers it for
      // one cycle and retires it
      d.fair = dec_slot.fair;
      if (d.fair) d.ready_at = now + retire_wait - 1;
      case (urand(
          0, 9
      ))
        0, 1, 2: begin
          d.outcome = OutDetected;
          d.lost = chance(20);
        end
        3, 4, 5: d.outcome = OutEarlyTerm;
        default: d.outcome = OutNotDetected;
      endcase
      if (d.outcome != OutDetected) d.lost = 0;
      // The PBCH view differs only where a PBCH match passed, which rules out an early end
      d.lost_pbch = 0;
      if (chance(30)) begin
        d.outcome_pbch = OutDetected;
        d.lost_pbch = chance(20);
        if (d.outcome == OutEarlyTerm) d.outcome = OutNotDetected;
      end else begin
        d.outcome_pbch = (d.outcome == OutDetected) ? OutNotDetected : d.outcome;
      end
      jobs.push_back(d);
      n_dispatch++;
      last_progress = now;
      if (dec_slot.first_dispatch < 0) dec_slot.first_dispatch = now;
      if (live_jobs() > MaxInFlight) $fatal(1, "%0d jobs in flight", live_jobs());
      if (live_jobs() > max_live) max_live = live_jobs();
    end
    // The offer is withdrawn after the strobe cycle and the abort tells the downstream
    prev_job_hold = job_valid && !job_ready && !(slot_strobe && enable && !tb_turn_active);
    prev_job = job;

    // Completion bound inside a fair window: the proof's own for its table size, and the
    // slot's own from its table. The slot's energies and valid map are drawn at the swap, so
    // its bound is known from then on. Only an empty slot can end before the swap of its turn.
    if (fair_window) begin
      if (dec_slot == null) $fatal(1, "fair window without a decoding slot");
      if (fair_count <= 1 && fair_sizes <= 1 && retire_wait == ProofRetireWait
          && stat_wait == ProofStatWait && job_wait == ProofJobWait && idle_wait == ProofIdleWait
          && head_age_q > SlotBound) begin
        $fatal(1, "slot at the head for %0d cycles in a fair window, bound %0d", head_age_q,
               SlotBound);
      end
      if (!dec_slot.swapped && dec_slot.count > 0 && end_token) begin
        $fatal(1, "slot %0d ended before its swap", dec_slot.num);
      end
      if (dec_slot.swapped || dec_slot.count == 0) begin
        int limit;
        limit = dec_slot.bound(idle_wait, job_wait, retire_wait, stat_wait);
        if (head_age_q > limit) begin
          $fatal(1,
                 "slot %0d at the head for %0d cycles in a fair window, bound %0d (%0d entries, %0d walk requests, %0d jobs, %0d dispatched, screen %0b, strobe %0b)",
                 dec_slot.num, head_age_q, limit, dec_slot.count, dec_slot.walk_cycles,
                 dec_slot.job_keys.size(), dec_slot.order.size(), dec_slot.screen,
                 dec_slot.turn_hit);
        end
        if (end_token) bound_coverage(dec_slot, limit);
      end
    end
    if (fair_window && end_token) begin
      if (n_fair_ends == 0 || head_age_q < fair_age_min) fair_age_min = head_age_q;
      if (n_fair_ends == 0 || head_age_q > fair_age_max) fair_age_max = head_age_q;
      n_fair_ends++;
      if (dec_slot != null && dec_slot.fair) n_fair_own_ends++;
      if (dec_slot != null && dec_slot.ext_retires > 0) n_fair_decoded++;
    end

    // Status records and slot ends
    if (stat_valid && stat_ready) begin
      check_status();
      last_progress = now;
    end else if (slot_stats_valid) begin
      $fatal(1, "slot statistics without a slot end");
    end
    prev_stat_hold = stat_valid && !stat_ready;
    prev_stat = stat;

    // Decoding slot from the queue
    if (dec_slot == null && waiting.size() > 0) dec_slot = waiting.pop_front();


    // Push of the slot committed at the last turn
    if (push_due) begin
      push_due = 0;
      if (waiting.size() >= ClosedSlotDepth) begin
        if (!evt_slot_lost) $fatal(1, "slot %0d should be lost", tb_slot_count);
        n_lost++;
        last_pushed = null;
      end else begin
        slot_exp s;
        if (evt_slot_lost) $fatal(1, "slot %0d lost with room in the queue", tb_slot_count);
        s = new(tb_slot_count, (bank.count > TableDepth) ? TableDepth : int'(bank.count), bank);
        s.turn_cycle = turn_cycle;
        s.screen = turn_screen;
        if (s.num == 1 && n_resets == 0) first_on = turn_screen;
        s.thresh = screen_thresh;
        s.bounds = mstop_bounds;
        if (s.screen) n_screen_slots++;
        s.quiet = dec_slot == null && waiting.size() == 0;
        s.fair  = turn_fair;
        if (s.fair && fair_worst_pct > 0) s.worst = chance(fair_worst_pct);
        if (s.fair) n_fair_pushed++;
        if (s.count == TableDepth && s.tbl.entry[0].size_mask == 4'hF && s.tbl.carrier[0].size_a[0] == 12) begin
          n_full_slots++;
        end
        waiting.push_back(s);
        last_pushed = s;
        if (dec_slot == null) dec_slot = waiting.pop_front();
      end
    end else if (evt_slot_lost) begin
      $fatal(1, "slot lost outside a turn");
    end

    // Abort
    if (abort_due) begin
      abort_due = 0;
      if (abort != abort_expected) $fatal(1, "abort %0b, expected %0b", abort, abort_expected);
      if (abort) begin
        n_aborts++;
        if (retire_valid) n_retire_at_abort++;
        foreach (jobs[i]) if (jobs[i].state == StOffer || jobs[i].state == StHanded) n_kept++;
        foreach (jobs[i]) begin
          // Offered or handed-off results are kept, every other job is dropped
          if (jobs[i].state == StWait) begin
            if (jobs[i].fair) n_fair_dispatched_drops++;
            jobs[i].state = StDropped;
            jobs[i].slot.key_state[jobs[i].key] = StDropped;
          end
        end
      end
    end else if (abort) begin
      $fatal(1, "abort outside T+1");
    end

    // Turn start and strobe errors
    exp_turn = slot_strobe && enable && !tb_turn_active;
    exp_err  = slot_strobe && enable && tb_turn_active;
    if (turn_start != exp_turn) $fatal(1, "turn_start %0b, expected %0b", turn_start, exp_turn);
    if (evt_strobe_err != exp_err)
      $fatal(1, "strobe error %0b, expected %0b", evt_strobe_err, exp_err);
    if (turn_active != (tb_turn_active || exp_turn)) $fatal(1, "turn_active %0b", turn_active);
    if (exp_err) n_strobe_err++;

    // Swap
    if (tb_turn_active) begin
      bit exp_swap;
      exp_swap = rcv_idle && !energy_pending && (now - turn_cycle >= 3);
      if (rcv_idle && energy_pending && now - turn_cycle >= 3) n_pending_delays++;
      if (swap != exp_swap)
        $fatal(
            1, "swap %0b, expected %0b, %0d cycles after the turn", swap, exp_swap, now - turn_cycle
        );
      if (swap) begin
        tb_turn_active = 0;
        map_next = (turns_done <= 1) ? '1 : random_map();
        map_due = 1;
        if (last_pushed != null) begin
          last_pushed.map = map_next;
          last_pushed.swapped = 1;
          random_energy(last_pushed);
          if (last_pushed.num == 1 && first_screen != "") begin
            for (int i = 0; i < 256; i++) begin
              case (first_screen)
                "none":  last_pushed.energy[i] = 3348;
                "all":   last_pushed.energy[i] = 0;
                default: last_pushed.energy[i] = (i < 24) ? 0 : 3348;
              endcase
            end
          end
          for (int i = 0; i < 256; i++) energy_store[i] = EnergyW'(last_pushed.energy[i]);
        end
      end
    end else if (swap) begin
      $fatal(1, "swap outside a turn");
    end

    // End of the walk, for the bucket pass timing
    strobe_in_pass = 0;
    if (dec_slot != null && !dec_slot.turn_hit && dec_slot.walk_end < 0) begin
      if (walking) dec_slot.walk_seen = 1;
      else if (dec_slot.walk_seen) dec_slot.walk_end = now;
    end

    if (exp_turn) begin
      bit armed;
      turn_screen = screen_enable;
      if (dec_slot != null && dec_slot.screen && !dec_slot.turn_hit && dec_slot.first_dispatch < 0
          && walking)
        n_screen_cut++;
      // Verdicts in flight at the strobe, read inside the scheduler for coverage only
      if (dut.screen_busy) n_screen_inflight++;
      if ((dut.u_jobs.b_valid_q & dut.u_jobs.b_screened_q) != '0) n_screen_pass_cut++;
      turn_cycle = now;
      tb_turn_active = 1;
      tb_slot_count++;
      turns_done++;
      armed = dec_slot != null && !dec_slot.turn_hit;
      abort_expected = armed && (live_at(now) > 0 || (job_valid && !job_ready));
      if (armed && live_at(now) == 0 && job_valid && !job_ready) n_withdrawn++;
      abort_due = 1;
      push_due  = 1;
      if (dec_slot != null) begin
        if (!dec_slot.turn_hit && dec_slot.first_dispatch < 0 && walking) begin
          n_cut_walks++;
          dec_slot.cut_in_walk = 1;
        end
        if (!dec_slot.turn_hit) begin
          dec_slot.cut_cycle = now;
          if (dec_slot.screen && dec_slot.walk_end >= 0) begin
            dec_slot.model();
            foreach (dec_slot.job_keys[i]) begin
              if (dec_slot.job_screened[dec_slot.job_keys[i]]
                  && now <= dec_slot.walk_end + longint'(i / 2) + 1)
                strobe_in_pass = 1;
            end
            if (strobe_in_pass) n_pass_strobes++;
          end
        end
        dec_slot.turn_hit = 1;
      end
      foreach (waiting[i]) if (!waiting[i].turn_hit) waiting[i].cut_cycle = now;
      foreach (waiting[i]) waiting[i].turn_hit = 1;
      last_pushed = null;
      turn_fair   = next_fair;
      // The first turn commits a full table, every entry with four distinct sizes
      if (turn_fair) begin
        bank_next = fair_bank();
        bank_due  = 1;
      end else if (chance(85) || turns_done == 1) begin
        bank_next = random_bank(turns_done == 1);
        bank_due  = 1;
      end
      next_fair = 0;
      if (fair_pct > 0) next_fair = chance(fair_pct);
      if (turns_done >= turns_wanted) draining = 1;
      else plan_next_strobe();
      // The first slot runs undisturbed, for the dispatch latency of a full table
      if (turns_done == 1) begin
        clear_strobe_plan();
        wait_idle = 1;
        stall_until = 0;
      end
    end

    // Slot counter, read from the cycle after the turn
    if (int'(slot_count) != (tb_slot_count & 16'hFFFF) && !exp_turn) begin
      $fatal(1, "slot count %0d, expected %0d", slot_count, tb_slot_count);
    end

    if (walking && dec_slot == null) $fatal(1, "walking without a decoding slot");
    if (dec_slot != null && screen_enable != dec_slot.screen) dec_slot.enable_changed = 1;
    overrun_owner = dec_slot;

    // In flight: a job the downstream still holds keeps the status bit set
    foreach (jobs[i]) begin
      if ((jobs[i].state == StOffer || jobs[i].state == StHanded) && jobs[i].disp_cycle < now && !in_flight) begin
        $fatal(1, "in_flight low with job %0d outstanding", jobs[i].idx);
      end
    end
  endtask

  task automatic check_status();
    slot_exp s;
    s = dec_slot;
    if (s == null) $fatal(1, "status output without a decoding slot");
    s.model();
    if (stat.kind == StatSlotEnd) begin
      stat_req_t exp;
      if (s.next_rec != s.count)
        $fatal(1, "slot %0d end after %0d of %0d records", s.num, s.next_rec, s.count);
      exp = '0;
      exp.kind = StatSlotEnd;
      exp.rec.slot = 16'(s.num);
      if (stat != exp) $fatal(1, "slot end %h, expected %h", stat, exp);
      if (s.boundary < 0) s.boundary = s.count;
      if (!slot_stats_valid) $fatal(1, "no slot statistics with the slot end");
      if (int'(slot_stats.slot) != s.num
          || int'(slot_stats.jobs_decoded) != s.ext_retires
          || int'(slot_stats.entries_merged) != s.merged_upto[s.boundary]
          || int'(slot_stats.detected) != s.cnt_detected
          || int'(slot_stats.early_term) != s.cnt_early
          || int'(slot_stats.dropped) != s.cnt_dropped
          || int'(slot_stats.invalid) != s.cnt_invalid
          || int'(slot_stats.missing_cce) != s.cnt_missing
          || int'(slot_stats.escalated) != s.ext_escalated
          || int'(slot_stats.screened) != s.n_screened) begin
        $fatal(
            1,
            "slot %0d statistics %p, expected jobs %0d merged %0d det %0d early %0d drop %0d inv %0d miss %0d esc %0d scr %0d",
            s.num, slot_stats, s.ext_retires, s.merged_upto[s.boundary], s.cnt_detected,
            s.cnt_early, s.cnt_dropped, s.cnt_invalid, s.cnt_missing, s.ext_escalated,
            s.n_screened);
      end
      screen_coverage(s);
      if (s.ext_escalated > 0) n_slots_escalated++;
      // Overrun: full job table, every job dropped at a strobe, every not-walked record
      begin
        int made;
        int exp_overruns;
        made = 0;
        foreach (s.job_keys[i]) if (s.job_owner[s.job_keys[i]] < s.boundary) made++;
        exp_overruns = s.overrun_upto[s.boundary] + (s.count - s.boundary);
        if (s.turn_hit) exp_overruns += made - s.ext_retires - s.n_screened;
        if (s.overruns != exp_overruns) begin
          $fatal(1, "slot %0d: %0d overrun events, expected %0d", s.num, s.overruns, exp_overruns);
        end
      end
      if (!s.turn_hit && s.next_dispatch != s.order.size()) begin
        $fatal(1, "slot %0d ended with %0d of %0d jobs dispatched", s.num, s.next_dispatch,
               s.order.size());
      end
      n_ends++;
      if (s.count == 0) n_empty++;
      if (s.boundary == 0 && s.count > 0) n_closed++;
      dec_slot = null;
      return;
    end
    if (slot_stats_valid) $fatal(1, "slot statistics with a record");
    if (s.next_rec >= s.count) $fatal(1, "slot %0d: record beyond count %0d", s.num, s.count);
    if (stat.rec.not_walked) begin
      stat_req_t exp;
      if (!s.turn_hit)
        $fatal(1, "slot %0d entry %0d not walked without a strobe", s.num, s.next_rec);
      if (s.first_dispatch >= 0) $fatal(1, "slot %0d: not-walked record after dispatch", s.num);
      if (s.boundary < 0) s.boundary = s.next_rec;
      exp = '0;
      exp.kind = StatRecord;
      exp.rec.slot = 16'(s.num);
      exp.rec.entry = EntryW'(s.next_rec);
      exp.rec.outcome = OutDropped;
      exp.rec.not_walked = 1'b1;
      if (stat != exp) $fatal(1, "slot %0d not-walked record %h, expected %h", s.num, stat, exp);
      n_not_walked++;
    end else begin
      stat_req_t exp;
      if (s.boundary >= 0)
        $fatal(1, "slot %0d: walked record %0d after a not-walked one", s.num, s.next_rec);
      exp = expected_record(s, s.next_rec);
      if (stat != exp) begin
        $display("got      %p", stat);
        $display("expected %p", exp);
        $fatal(1, "slot %0d entry %0d record mismatch", s.num, s.next_rec);
      end
    end
    // Last record of a job-owning entry in the fully screened first slot
    if (first_screen == "all" && s.num == 1 && n_resets == 0 && first_lat < 0) begin
      bit later;
      later = 0;
      foreach (s.job_keys[i]) if (s.job_owner[s.job_keys[i]] > s.next_rec) later = 1;
      if (!later) first_lat = now - s.turn_cycle;
    end
    case (stat.rec.outcome)
      OutDetected: s.cnt_detected++;
      OutEarlyTerm: s.cnt_early++;
      OutDropped: s.cnt_dropped++;
      default: ;
    endcase
    if (stat.rec.invalid) s.cnt_invalid++;
    if (stat.rec.missing_cce) s.cnt_missing++;
    if (stat.rec.kind == KindPbch && !stat.rec.not_walked) begin
      if (stat.rec.invalid) n_pbch_invalid++;
      else n_pbch_records++;
    end
    s.next_rec++;
    n_records++;
  endtask

  // Slots that ended in a fair window, by the parts of their bound
  task automatic bound_coverage(slot_exp s, int limit);
    int slack;
    bit merged;
    bit pbch;
    bit screened;
    slack = limit - int'(head_age_q);
    if (n_bound_ends == 0 || slack < bound_slack_min) begin
      bound_slack_min = slack;
      bound_tight_age = head_age_q;
      bound_tight_limit = limit;
      bound_tight_slot = s.num;
    end
    if (n_bound_ends == 0 || slack > bound_slack_max) bound_slack_max = slack;
    n_bound_ends++;
    merged = 0;
    pbch = 0;
    screened = 0;
    foreach (s.job_keys[i]) begin
      if (s.job_pbch[s.job_keys[i]]) pbch = 1;
      if (s.job_screened[s.job_keys[i]]) screened = 1;
    end
    if (s.merged_upto[s.count] > 0) merged = 1;
    if (s.count > 1) n_bound_tables++;
    if (merged) n_bound_merged++;
    if (pbch) n_bound_pbch++;
    if (screened) n_bound_screened++;
    if (s.turn_hit && s.job_keys.size() > 0) begin
      n_bound_hit++;
      if (bound_hit_slack_min < 0 || slack < bound_hit_slack_min) bound_hit_slack_min = slack;
    end
    if (s.job_keys.size() == NumJobs) n_bound_full++;
    if (s.worst) begin
      n_bound_worst++;
      if (bound_worst_slack_min < 0 || slack < bound_worst_slack_min) bound_worst_slack_min = slack;
    end
  endtask

  // Screen cases seen in a slot that ended, from the model
  task automatic screen_coverage(slot_exp s);
    bit pass_retired;
    bit pass_dropped;
    if (s.enable_changed) n_enable_changed++;
    if (!s.screen) return;
    // A strobe that split the screened jobs of the pass into retired and dropped
    pass_retired = 0;
    pass_dropped = 0;
    foreach (s.key_screen[key]) begin
      if (s.key_screen[key] == StRetired) pass_retired = 1;
      else if (s.walk_end >= 0) pass_dropped = 1;
    end
    if (s.turn_hit && pass_retired && pass_dropped) n_pass_split++;
    foreach (s.job_keys[i]) begin
      int key;
      int named;
      int first;
      int last;
      int energy;
      int limit;
      int second_row;
      key = s.job_keys[i];
      if (s.job_owner[key] >= s.boundary) continue;
      first = s.job_store[key];
      last = first + (1 << slot_exp::key_al(key)) - 1;
      energy = s.job_energy(key);
      limit = s.job_limit(key);
      if (s.job_screened[key]) begin
        n_screened_jobs++;
        n_level_screened[slot_exp::key_al(key)]++;
      end else begin
        n_unscreened_on++;
        n_level_kept[slot_exp::key_al(key)]++;
      end
      n_level_on[slot_exp::key_al(key)]++;
      // A row or the last CCE decides the verdict when the job would go the other way without it
      if (first / 16 != last / 16) begin
        n_two_rows++;
        if (s.job_screened[key]) n_two_rows_screened++;
        else n_two_rows_kept++;
        second_row = 0;
        for (int i = (last / 16) * 16; i <= last; i++) second_row += s.energy[i];
        if ((energy < limit) != (energy - second_row < limit)) n_second_row_decides++;
      end
      if (last == 255) begin
        n_last_cce++;
        if ((energy < limit) != (energy - s.energy[255] < limit)) n_last_cce_decides++;
      end
      if (energy == limit) n_equal++;
      if (limit > 0 && energy == limit) n_equal_nonzero++;
      if (limit > 0 && energy == limit - 1) n_one_short++;
      if (limit > 0 && energy >= 32768) n_energy_wide++;
      if (limit >= 32768) n_limit_wide++;
      if (limit == 0) n_zero_thresh++;
      if (!s.job_screened[key]) continue;
      named = 0;
      for (int e = 0; e < s.boundary; e++) begin
        for (int p = 0; p < 4; p++) if (s.size_key[e][p] == key) named++;
      end
      if (named > 1) n_screen_merged++;
      if (s.job_dci[key] && s.job_pbch[key]) n_screen_both_kinds++;
    end
  endtask

  task automatic finish_test();
    $display("records %0d (not walked %0d), slot ends %0d, dispatches %0d, retires %0d", n_records,
             n_not_walked, n_ends, n_dispatch, n_retire);
    $display(
        "aborts %0d, lost slots %0d, strobe errors %0d, overrun events %0d, full tables %0d, cut walks %0d, resets %0d, max in flight %0d",
        n_aborts, n_lost, n_strobe_err, n_overrun, n_full_slots, n_cut_walks, n_resets, max_live);
    $display(
        "jobs kept at an abort %0d, withdrawn offers %0d, retires in an abort cycle %0d, empty slots %0d, slots without a walked entry %0d",
        n_kept, n_withdrawn, n_retire_at_abort, n_empty, n_closed);
    if (lat_n > 0)
      $display(
          "strobe to first job offer, %0d entries: %0d to %0d cycles over %0d slots",
          TableDepth,
          lat_min,
          lat_max,
          lat_n
      );
    if (lat_full_n > 0) begin
      $display("strobe to first job offer, %0d entries x 4 sizes: %0d to %0d cycles over %0d slots",
               TableDepth, lat_full_min, lat_full_max, lat_full_n);
    end
    // Latency from the strobe to the first dispatch, met by the undisturbed first slot. A first
    // slot with every job screened offers nothing, so there we take its last walked record,
    // which leaves after the bucket pass has retired every job.
    if (first_screen != "all" && lat_full_n == 0) $fatal(1, "no full-table offer latency measured");
    if (first_screen == "all") begin
      $display(
          "first slot, %0d entries x 4 sizes, screen on, all screened: %0d cycles to the last job record",
          TableDepth, first_lat);
    end else if (first_screen != "") begin
      $display(
          "first slot, %0d entries x 4 sizes, screen on, %s screened: %0d cycles to the first offer",
          TableDepth, first_screen, first_lat);
    end else begin
      $display("first slot, %0d entries x 4 sizes, screen on %0b: %0d cycles to the first offer",
               TableDepth, first_on, first_lat);
    end
    if (first_lat < 0) $fatal(1, "first slot latency not measured");
    if (n_resets != resets_wanted) $fatal(1, "%0d of %0d resets applied", n_resets, resets_wanted);
    $display(
        "slot ends in a fair window %0d (%0d of the %0d fair slots queued, %0d with a job retired by an engine), %0d to %0d cycles at the head%s",
        n_fair_ends, n_fair_own_ends, n_fair_pushed, n_fair_decoded, fair_age_min, fair_age_max,
        (fair_count <= 1 && fair_sizes <= 1 && retire_wait == ProofRetireWait
         && stat_wait == ProofStatWait && job_wait == ProofJobWait && idle_wait == ProofIdleWait)
            ? $sformatf(", bound %0d", SlotBound) : "");
    // Without enough fair windows the bound would be checked in name only
    if (fair_pct > 0 && n_fair_ends < FairEndsMin) begin
      $fatal(1, "%0d slot ends in a fair window, at least %0d needed", n_fair_ends, FairEndsMin);
    end
    $display(
        "slot bound from the table: %0d slot ends, %0d to %0d cycles of slack, least %0d of %0d cycles in slot %0d",
        n_bound_ends, bound_slack_min, bound_slack_max, bound_tight_age, bound_tight_limit,
        bound_tight_slot);
    $display(
        "slot bound from the table: slots of several entries %0d, with merged jobs %0d, PBCH jobs %0d, screened jobs %0d, a strobe %0d%s, a full job table %0d, every wait at its limit %0d%s",
        n_bound_tables, n_bound_merged, n_bound_pbch, n_bound_screened, n_bound_hit,
        (n_bound_hit > 0) ? $sformatf(" (least slack %0d)", bound_hit_slack_min) : "",
        n_bound_full, n_bound_worst,
        (n_bound_worst > 0) ? $sformatf(" (least slack %0d)", bound_worst_slack_min) : "");
    if (last_cut_pct > 0) $display("strobes at the last job of a slot %0d", n_last_cuts);
    $display("dispatched jobs of fair slots that the engines dropped at an abort %0d",
             n_fair_dispatched_drops);
    if (fair_pct > 0 && (fair_count > 1 || fair_sizes > 1)) begin
      if (n_bound_tables == 0 || n_bound_merged == 0 || n_bound_pbch == 0 || n_bound_hit == 0
          || n_bound_full == 0 || (screen_pct > 0 && n_bound_screened == 0)
          || (fair_worst_pct > 0 && n_bound_worst == 0))
        $fatal(1, "slot bound cases not exercised");
    end
    if (n_records == 0 || n_ends == 0 || n_dispatch == 0 || n_retire == 0) begin
      $fatal(1, "nothing checked");
    end
    $display("escalated retires %0d, slots counting escalated jobs %0d", n_retire_escalated,
             n_slots_escalated);
    if (n_retire_escalated == 0 || n_slots_escalated == 0) $fatal(1, "CNT_ESCALATED not exercised");
    $display("PBCH jobs %0d, jobs of both kinds %0d, PBCH records %0d valid and %0d invalid",
             n_pbch_jobs, n_both_kinds, n_pbch_records, n_pbch_invalid);
    if (n_pbch_jobs == 0 || n_both_kinds == 0 || n_pbch_records == 0 || n_pbch_invalid == 0) begin
      $fatal(1, "PBCH entries not exercised");
    end
    $display(
        "screen: %0d slots on, jobs %0d screened and %0d not, per level %0d %0d %0d %0d %0d, two rows %0d, last CCE %0d, S = T x AL %0d, T = 0 %0d",
        n_screen_slots, n_screened_jobs, n_unscreened_on, n_level_on[0], n_level_on[1],
        n_level_on[2], n_level_on[3], n_level_on[4], n_two_rows, n_last_cce, n_equal,
        n_zero_thresh);
    $display(
        "screen: merged screened jobs %0d, screened jobs of both kinds %0d, entries all screened %0d, early with a screened size %0d, walks cut %0d (%0d with verdicts in flight), strobes meeting screened jobs in the bucket pass %0d, enable changed in a slot %0d, swaps held by energy writes %0d",
        n_screen_merged, n_screen_both_kinds, n_all_screened_entries, n_early_with_screened,
        n_screen_cut, n_screen_inflight, n_screen_pass_cut, n_enable_changed, n_pending_delays);
    $display(
        "screen: screened and kept by level %0d/%0d %0d/%0d %0d/%0d %0d/%0d %0d/%0d, two rows %0d/%0d, decided by the second row %0d, by CCE 255 %0d",
        n_level_screened[0], n_level_kept[0], n_level_screened[1], n_level_kept[1],
        n_level_screened[2], n_level_kept[2], n_level_screened[3], n_level_kept[3],
        n_level_screened[4], n_level_kept[4], n_two_rows_screened, n_two_rows_kept,
        n_second_row_decides, n_last_cce_decides);
    $display(
        "screen: S = T x AL with T > 0 %0d, S = T x AL - 1 %0d, S from 32768 %0d, T x AL from 32768 %0d, screened jobs of walks cut while walking %0d",
        n_equal_nonzero, n_one_short, n_energy_wide, n_limit_wide, n_walk_cut_screened);
    $display("screen: strobes before a screened retire of the pass %0d, slots split by them %0d",
             n_pass_strobes, n_pass_split);
    if (n_pending_delays == 0) $fatal(1, "energy_pending never held a swap");
    if (last_cut_pct > 0 && n_last_cuts == 0) $fatal(1, "no strobe met the last job of a slot");
    if (pass_cut_pct > 0 && (n_screen_pass_cut == 0 || n_pass_strobes == 0 || n_pass_split == 0))
      $fatal(1, "no strobe met screened jobs in the bucket pass");
    if (screen_pct > 0 && screen_pct < 100 && n_enable_changed == 0)
      $fatal(1, "enable never changed during a slot");
    if (screen_pct > 0 && first_screen == "" && turns_wanted >= 150) begin
      if (n_screened_jobs == 0 || n_unscreened_on == 0 || n_two_rows == 0 || n_last_cce == 0
          || n_equal == 0 || n_zero_thresh == 0 || n_screen_merged == 0 || n_screen_both_kinds == 0
          || n_all_screened_entries == 0 || n_screen_cut == 0 || n_screen_inflight == 0)
        $fatal(1, "screen cases not exercised");
      foreach (n_level_on[i]) if (n_level_on[i] == 0) $fatal(1, "screen never ran at level %0d", i);
      foreach (n_level_on[i]) begin
        if (n_level_screened[i] == 0 || n_level_kept[i] == 0)
          $fatal(1, "level %0d: no screened or no kept job", i);
      end
      if (n_two_rows_screened == 0 || n_two_rows_kept == 0 || n_second_row_decides == 0
          || n_last_cce_decides == 0 || n_equal_nonzero == 0 || n_one_short == 0
          || n_energy_wide == 0 || n_limit_wide == 0 || n_walk_cut_screened == 0)
        $fatal(1, "screen boundary cases not exercised");
    end

    // Latency budget, judged after every other check
    if (first_screen != "all" && lat_full_max > 320) begin
      $fatal(1, "budget miss: full-table offer latency %0d cycles, budget 320", lat_full_max);
    end
    if (first_lat > 320) $fatal(1, "budget miss: first slot latency %0d, budget 320", first_lat);
    $display("TEST PASSED");
    $finish;
  endtask

endmodule
