// Shared widths, types and register offsets of Hunedoara-SCL
package hnd_pkg;

  // Build options (defaults of hnd_top)
  localparam int unsigned DefaultNumEngines = 2;
  localparam bit DefaultFastNodes = 1'b1;
  localparam bit DefaultEarlyTerm = 1'b1;
  localparam bit DefaultAdaptiveList = 1'b1;

  // Code sizes
  // Layout builds may set a smaller mother code through HND_NMAX
`ifdef HND_NMAX
  localparam int unsigned NMax = `HND_NMAX;
`else
  localparam int unsigned NMax = 512;
`endif
  localparam int unsigned NMaxLog = $clog2(NMax);
  localparam int unsigned NMinLog = 5;
  localparam int unsigned ListSize = 8;
  localparam int unsigned SlotW = $clog2(ListSize);
  localparam int unsigned ShortListSize = 2;

  // List size of one decode pass
  typedef enum logic {
    ListFull  = 1'b0,
    ListShort = 1'b1
  } list_e;
  localparam int unsigned KMax = 164;
  localparam int unsigned AMin = 12;
  localparam int unsigned AMax = 140;
  localparam int unsigned CrcLen = 24;
  localparam int unsigned RntiW = 16;
  localparam int unsigned FastNodeMax = 32;
  localparam int unsigned FastPosW = $clog2(FastNodeMax);

  // PBCH code of TS 38.212 section 7.1, decoded as an AL8 job
  localparam int unsigned PbchA = 32;
  localparam logic [2:0] PbchAl = 3'd3;

  // Number formats
  localparam int unsigned LlrInW = 6;
  localparam int unsigned LlrW = 8;
  localparam int signed LlrMax = 127;
  localparam int unsigned PmW = 12;
  localparam int unsigned PmMax = 4095;
  localparam int unsigned NormSumW = 16;
  localparam int unsigned CycleW = 16;

  // Metric stop: a threshold per sixteenth of the code, in sixteenths of the mean LLR magnitude
  localparam int unsigned MstopSteps = 16;
  localparam int unsigned MstopStepW = $clog2(MstopSteps);
  localparam int unsigned MstopEntryW = 12;
  localparam int unsigned MstopFrac = 4;
  localparam int unsigned MstopThreshW = MstopEntryW + LlrW - 1 - MstopFrac;
  typedef logic [MstopSteps-1:0][MstopEntryW-1:0] mstop_table_t;

  // Soft-bit stream and CCE store
  localparam int unsigned Lanes = 16;
  localparam int unsigned StreamW = Lanes * LlrInW;
  localparam int unsigned CceLlrs = 108;
  localparam int unsigned CceBeats = 7;
  localparam int unsigned CcesPerHalf = 256;
  localparam int unsigned CceW = $clog2(CcesPerHalf);
  localparam int unsigned BeatW = 3;
  localparam int unsigned StoreAddrW = CceW + BeatW;
  localparam int unsigned StoreWords = 1 << StoreAddrW;

  // Slot configuration
  localparam int unsigned NumCarriers = 4;
  localparam int unsigned CarrierW = $clog2(NumCarriers);
  localparam int unsigned NumRntis = 8;
  localparam int unsigned RntiIdxW = $clog2(NumRntis);

  // CRC hypotheses: the RNTI indices, then the PBCH check
  localparam int unsigned NumHyps = NumRntis + 1;
  localparam int unsigned PbchHyp = NumRntis;

  localparam int unsigned NumSizes = 4;
  // The scheduler's layout build may shrink the table and the job count
`ifdef HND_TABLE_DEPTH
  localparam int unsigned TableDepth = `HND_TABLE_DEPTH;
`else
  localparam int unsigned TableDepth = 64;
`endif
  localparam int unsigned EntryW = $clog2(TableDepth);
  localparam int unsigned TableCountW = $clog2(TableDepth + 1);
  localparam int unsigned CceCountW = $clog2(CcesPerHalf + 1);
  localparam int unsigned SizeW = 8;
  localparam int unsigned KW = 8;
  localparam int unsigned EW = 11;
  localparam int unsigned SlotNumW = 16;

  // Metric-stop tables by aggregation level and code class. The class of a job is the
  // number of class boundaries at or below its K, and table 4 x level + class serves it.
  localparam int unsigned MstopLevels = 5;
  localparam int unsigned MstopClasses = 4;
  localparam int unsigned MstopBounds = MstopClasses - 1;
  localparam int unsigned MstopTables = MstopLevels * MstopClasses;
  localparam int unsigned MstopClassW = $clog2(MstopClasses);
  localparam int unsigned MstopIndexW = $clog2(MstopTables);
  typedef logic [MstopBounds-1:0][KW-1:0] mstop_bounds_t;
  typedef mstop_table_t [MstopTables-1:0] mstop_file_t;

  // What an engine copies at the start of a decode: the stop steps and the gate entry
  typedef struct packed {
    logic [MstopEntryW-1:0] gate;
    mstop_table_t           steps;
  } mstop_copy_t;

  // Read-port request of an engine at the start of a decode
  typedef struct packed {
    logic [2:0]    al;
    logic [KW-1:0] k;
  } mstop_req_t;

  // Reset values, the only place in the RTL that holds them: the boundaries B1 to B3 and
  // the 20 tables, table 4 x level + class first, step 0 first
  // verilog_format: off
  localparam int unsigned MstopBoundsResetValues[MstopBounds] = '{56, 80, 164};
  localparam int unsigned MstopResetEntries[MstopTables][MstopSteps] = '{
      '{104, 104, 104, 104, 151, 151, 192, 245,
        284, 284, 320, 324, 382, 400, 400, 400},
      '{4095, 4095, 4095, 4095, 4095, 4095, 4095, 4095,
        4095, 4095, 4095, 4095, 4095, 4095, 4095, 4095},
      '{4095, 4095, 4095, 4095, 4095, 4095, 4095, 4095,
        4095, 4095, 4095, 4095, 4095, 4095, 4095, 4095},
      '{4095, 4095, 4095, 4095, 4095, 4095, 4095, 4095,
        4095, 4095, 4095, 4095, 4095, 4095, 4095, 4095},
      '{189, 189, 189, 189, 403, 403, 490, 617,
        823, 823, 884, 967, 1059, 1177, 1239, 1243},
      '{170, 170, 170, 170, 286, 286, 374, 425,
        595, 595, 680, 742, 782, 838, 863, 863},
      '{164, 164, 164, 164, 277, 277, 324, 331,
        380, 448, 497, 519, 565, 583, 583, 583},
      '{4095, 4095, 4095, 4095, 4095, 4095, 4095, 4095,
        4095, 4095, 4095, 4095, 4095, 4095, 4095, 4095},
      '{348, 348, 348, 348, 624, 624, 894, 1248,
        1571, 1571, 1768, 2128, 2407, 2668, 2887, 2954},
      '{328, 328, 328, 328, 643, 643, 893, 1299,
        1596, 1596, 1838, 2049, 2260, 2519, 2614, 2614},
      '{340, 340, 340, 340, 676, 676, 863, 1012,
        1131, 1301, 1496, 1683, 1870, 2002, 2083, 2113},
      '{235, 235, 235, 235, 320, 448, 537, 615,
        721, 806, 941, 977, 1005, 1005, 1023, 1023},
      '{593, 593, 593, 593, 904, 904, 1111, 1488,
        1780, 1780, 1972, 2284, 2468, 2754, 3118, 3258},
      '{559, 559, 559, 559, 888, 888, 1042, 1352,
        1555, 1555, 1784, 1991, 2220, 2387, 2544, 2613},
      '{506, 506, 506, 506, 814, 814, 933, 1193,
        1271, 1438, 1583, 1765, 1871, 1994, 2083, 2128},
      '{176, 176, 266, 436, 490, 589, 685, 752,
        828, 918, 1001, 1014, 1079, 1098, 1098, 1098},
      '{555, 555, 555, 555, 855, 855, 1052, 1409,
        1696, 1696, 1906, 2159, 2357, 2628, 2890, 2946},
      '{555, 555, 555, 555, 845, 845, 1017, 1253,
        1564, 1564, 1703, 1951, 2139, 2278, 2465, 2537},
      '{536, 536, 536, 536, 811, 811, 963, 1181,
        1275, 1485, 1623, 1751, 1933, 2057, 2118, 2139},
      '{186, 186, 276, 452, 521, 632, 711, 748,
        836, 947, 1031, 1052, 1123, 1127, 1170, 1170}
  };
  // verilog_format: on

  function automatic mstop_file_t mstop_reset_file();
    mstop_file_t file;
    for (int t = 0; t < MstopTables; t++) begin
      for (int j = 0; j < MstopSteps; j++) begin
        file[t][j] = MstopEntryW'(MstopResetEntries[t][j]);
      end
    end
    return file;
  endfunction

  function automatic mstop_bounds_t mstop_reset_bounds();
    mstop_bounds_t bounds;
    for (int b = 0; b < MstopBounds; b++) begin
      bounds[b] = KW'(MstopBoundsResetValues[b]);
    end
    return bounds;
  endfunction

  // Adaptive list at reset: the enable and the gate entry of each table (4095: no limit)
  localparam bit AlEnableReset = 1'b0;
  localparam int unsigned GateResetEntries[MstopTables] = '{
      4095,
      4095,
      4095,
      4095,
      4095,
      4095,
      4095,
      4095,
      4095,
      4095,
      4095,
      4095,
      4095,
      4095,
      4095,
      4095,
      4095,
      4095,
      4095,
      4095
  };

  // CCE-energy pre-screen. A CCE's energy is the sum of its 108 soft-bit magnitudes (at
  // most 108 x 31), and a half's energies are read as 16 rows of 16 CCEs.
  localparam int unsigned EnergyW = 12;
  localparam int unsigned EnergyRowCces = 16;
  localparam int unsigned EnergyRows = CcesPerHalf / EnergyRowCces;
  localparam int unsigned EnergyRowW = $clog2(EnergyRows);
  localparam int unsigned EnergyReadPorts = 2;
  localparam int unsigned JobEnergyW = EnergyW + 4;
  typedef logic [EnergyRowCces-1:0][EnergyW-1:0] energy_row_t;
  typedef logic [MstopTables-1:0][EnergyW-1:0] screen_file_t;

  // Screen at reset: the enable and the threshold of each (level, class), energy per CCE,
  // table 4 x level + class first (0 screens nothing)
  localparam bit ScreenEnableReset = 1'b1;
  localparam int unsigned ScreenResetEntries[MstopTables] = '{
      564,
      700,
      930,
      0,
      513,
      565,
      647,
      1012,
      494,
      521,
      552,
      683,
      492,
      505,
      522,
      585,
      494,
      501,
      508,
      543
  };

  function automatic screen_file_t screen_reset_file();
    screen_file_t file;
    for (int t = 0; t < MstopTables; t++) begin
      file[t] = EnergyW'(ScreenResetEntries[t]);
    end
    return file;
  endfunction

  localparam screen_file_t ScreenFileReset = screen_reset_file();
  localparam mstop_file_t MstopFileReset = mstop_reset_file();
  localparam mstop_bounds_t MstopBoundsReset = mstop_reset_bounds();

  // Class of a K, well defined for boundaries in any order
  function automatic logic [MstopClassW-1:0] mstop_class(logic [KW-1:0] k, mstop_bounds_t bounds);
    logic [MstopClassW-1:0] cls;
    cls = '0;
    for (int b = 0; b < MstopBounds; b++) begin
      cls += MstopClassW'(k >= bounds[b]);
    end
    return cls;
  endfunction

  function automatic logic [MstopIndexW-1:0] mstop_index(logic [2:0] al,
                                                         logic [MstopClassW-1:0] cls);
    return MstopIndexW'({al, cls});
  endfunction

  // Scheduler
`ifdef HND_NUM_JOBS
  localparam int unsigned NumJobs = `HND_NUM_JOBS;
`else
  localparam int unsigned NumJobs = 64;
`endif
  localparam int unsigned JobW = $clog2(NumJobs);
  localparam int unsigned MaxInFlight = 16;
  localparam int unsigned NumPrios = 4;
  localparam int unsigned NumAls = 5;
  localparam int unsigned ClosedSlotDepth = 4;
  localparam int unsigned PassLanes = 2;

  // Code descriptor cache
  localparam int unsigned CodeCacheDepth = 8;

  // Channel buffer load, 16 LLRs a word
  localparam int unsigned ChWords = NMax / Lanes;
  localparam int unsigned ChWordW = $clog2(ChWords);
  localparam int unsigned ChBufs = 2;

  // System bus and rings
  localparam int unsigned AxiAddrW = 40;
  localparam int unsigned AxiDataW = 128;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned AxiIdW = 4;
  localparam int unsigned AxiMaxOutstanding = 4;
  localparam int unsigned RingIdxW = 16;
  localparam int unsigned RingSizeLogW = 4;
  localparam int unsigned DescBytes = 64;
  localparam int unsigned DescBeats = 4;
  localparam int unsigned StatBytes = 16;

  // APB
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;

  // Register access from the APB decode of hnd_csr to a register file beside it. The
  // request is plain. capture marks the setup phase of a transfer, where read data and
  // errors are sampled, and cfg_idle is CFG_IDLE as the access phase after it will see it.
  typedef struct packed {
    logic                  capture;
    logic                  write;
    logic                  cfg_idle;
    logic                  wr_en;
    logic [ApbAddrW-3:0]   word;
    logic [ApbDataW-1:0]   wdata;
    logic [ApbDataW/8-1:0] wstrb;
  } reg_req_t;

  // Answer of a register file: the address is one of its registers, the access is refused
  typedef struct packed {
    logic                hit;
    logic                err;
    logic [ApbDataW-1:0] rdata;
  } reg_rsp_t;

  // Block identification, ASCII "HN" above the release number
  localparam logic [15:0] BlockTag = 16'h484E;
  localparam logic [7:0] VersionMajor = 8'd1;
  localparam logic [7:0] VersionMinor = 8'd3;
  localparam logic [31:0] BlockId = {BlockTag, VersionMajor, VersionMinor};

  // ------------------------------------------------------------------
  // Enumerations
  // ------------------------------------------------------------------

  // Aggregation level codes as written in a table entry
  typedef enum logic [2:0] {
    Al1  = 3'd0,
    Al2  = 3'd1,
    Al4  = 3'd2,
    Al8  = 3'd3,
    Al16 = 3'd4
  } al_e;

  // Table entry and match kinds, also the index of per-kind outcomes
  typedef enum logic {
    KindPdcch = 1'b0,
    KindPbch  = 1'b1
  } kind_e;
  localparam int unsigned NumKinds = 2;

  // Rate-matching mode
  typedef enum logic [1:0] {
    ModeRepeat   = 2'd0,
    ModePuncture = 2'd1,
    ModeShorten  = 2'd2
  } rm_mode_e;

  // Node classes of the fast-node walk; frozen and info are single leaves
  typedef enum logic [2:0] {
    ClsFrozen = 3'd0,
    ClsInfo   = 3'd1,
    ClsRate0  = 3'd2,
    ClsRate1  = 3'd3,
    ClsRep    = 3'd4,
    ClsSpc    = 3'd5
  } node_class_e;

  // Entry and job outcome, as written in a status record
  typedef enum logic [1:0] {
    OutNotDetected = 2'd0,
    OutDetected    = 2'd1,
    OutEarlyTerm   = 2'd2,
    OutDropped     = 2'd3
  } outcome_e;

  // Engine result beat kinds
  typedef enum logic {
    ResMatch = 1'b0,
    ResDone  = 1'b1
  } res_kind_e;

  // Engine-to-CRC event kinds
  typedef enum logic [1:0] {
    EvtStart = 2'd0,
    EvtFork  = 2'd1,
    EvtBits  = 2'd2,
    EvtEnd   = 2'd3
  } crc_evt_e;

  // Status channel kinds from the scheduler to the result writer
  typedef enum logic {
    StatRecord  = 1'b0,
    StatSlotEnd = 1'b1
  } stat_kind_e;

  // ------------------------------------------------------------------
  // Slot configuration
  // ------------------------------------------------------------------

  typedef struct packed {
    kind_e               kind;
    logic [1:0]          prio;
    logic [NumSizes-1:0] size_mask;
    logic [CarrierW-1:0] carrier;
    logic [2:0]          al;
    logic [CceW-1:0]     first_cce;
  } entry_t;

  typedef struct packed {
    logic [NumRntis-1:0][RntiW-1:0] rnti;
    logic [NumRntis-1:0]            rnti_valid;
    logic [NumSizes-1:0][SizeW-1:0] size_a;
    logic [CceW-1:0]                cce_base;
    logic [CceCountW-1:0]           cce_count;
  } carrier_t;

  typedef struct packed {
    logic [TableCountW-1:0]     count;
    carrier_t [NumCarriers-1:0] carrier;
    entry_t [TableDepth-1:0]    entry;
  } bank_t;

  // Control registers seen by the datapath
  typedef struct packed {
    logic                    enable;
    logic                    et_enable;
    logic                    al_enable;
    logic                    screen_enable;
    logic [PmW-1:0]          margin_thresh;
    logic [AxiAddrW-1:0]     desc_base;
    logic [RingSizeLogW-1:0] desc_size_log;
    logic [RingIdxW-1:0]     desc_rd_idx;
    logic [AxiAddrW-1:0]     stat_base;
    logic [RingSizeLogW-1:0] stat_size_log;
    logic [RingIdxW-1:0]     stat_rd_idx;
  } ctrl_t;

  // ------------------------------------------------------------------
  // Job flow: scheduler -> code -> rate recovery -> engine -> result
  // ------------------------------------------------------------------

  // One distinct decode, as dispatched by the scheduler
  typedef struct packed {
    logic [JobW-1:0]                job;
    logic [SlotNumW-1:0]            slot;
    logic [EntryW-1:0]              entry;
    logic [CarrierW-1:0]            carrier;
    logic [CceW-1:0]                first_cce;
    logic [CceW-1:0]                store_cce;
    logic [2:0]                     al;
    logic [SizeW-1:0]               a;
    logic [KW-1:0]                  k;
    logic [EW-1:0]                  e;
    logic [NumRntis-1:0][RntiW-1:0] rnti;
    logic [NumRntis-1:0]            rnti_valid;
    logic                           dci;
    logic                           pbch;
  } job_t;

  // A job with its code built; info_mask[i] set when u_i carries an information bit
  typedef struct packed {
    job_t            job;
    logic [3:0]      n_log;
    rm_mode_e        mode;
    logic [NMax-1:0] info_mask;
  } code_job_t;

  // One write of 16 LLRs into an engine's channel buffer
  typedef struct packed {
    logic                       buffer;
    logic [ChWordW-1:0]         word;
    logic [Lanes-1:0][LlrW-1:0] llr;
  } chbuf_wr_t;

  // One position of a Rate-1 or SPC node in reliability order
  typedef struct packed {
    logic [FastPosW-1:0] pos;
    logic [LlrW-2:0]     mag;
    logic                hard;
  } fast_entry_t;

  // Result beats from an engine; match beats precede the one done beat
  typedef struct packed {
    job_t                job;
    res_kind_e           kind;
    kind_e               match_kind;
    logic                early;
    logic [RntiIdxW-1:0] rnti_idx;
    logic [RntiW-1:0]    rnti;
    logic [PmW-1:0]      metric;
    logic [PmW-1:0]      margin;
    logic [SlotW-1:0]    path;
    logic [AMax-1:0]     payload;
    logic [CycleW-1:0]   cycles;
    logic                et_enabled;
    logic                accept;
    list_e               list;
    logic                al_enabled;
    logic                escalated;
  } eng_res_t;

  // Retire of one job into the scheduler, with the outcome each entry kind sees
  typedef struct packed {
    logic [JobW-1:0]         job;
    outcome_e [NumKinds-1:0] outcome;
    logic [NumKinds-1:0]     lost_desc;
    logic                    escalated;
    logic                    screened;
  } retire_t;

  // ------------------------------------------------------------------
  // Engine to CRC event stream
  // ------------------------------------------------------------------

  // EvtStart: k, a, rnti, rnti_valid, dci and pbch are valid; slot 0 alone is active.
  // EvtFork: new slot s takes the state of parent[s]; with count = 1 it then applies
  //          bits[s][0] as its next information bit, with count = 0 no bit. Slots with
  //          active[s] clear are dropped.
  // EvtBits: every active slot applies count (1 to 8) information bits, bits[s][0] first.
  // EvtEnd:  the final check runs on the active, unmarked slots; metric[s] are final.
  typedef struct packed {
    crc_evt_e                          kind;
    logic [ListSize-1:0][SlotW-1:0]    parent;
    logic [ListSize-1:0]               active;
    logic [ListSize-1:0][ListSize-1:0] bits;
    logic [3:0]                        count;
    logic [ListSize-1:0][PmW-1:0]      metric;
    logic [KW-1:0]                     k;
    logic [SizeW-1:0]                  a;
    logic [NumRntis-1:0][RntiW-1:0]    rnti;
    logic [NumRntis-1:0]               rnti_valid;
    logic                              dci;
    logic                              pbch;
  } crc_evt_t;

  // CRC event with its bit lanes, as the apply stage takes it. The job fields (ones_term,
  // rnti and the hypothesis masks) hold for a start event only.
  typedef struct packed {
    crc_evt_e                          kind;
    logic [ListSize-1:0]               active;
    logic [ListSize-1:0][SlotW-1:0]    parent;
    logic [ListSize-1:0][ListSize-1:0] bits;
    logic [ListSize-1:0][CrcLen-1:0]   col;
    logic [ListSize-1:0]               write;
    logic [ListSize-1:0][KW-1:0]       pos;
    logic [CrcLen-1:0]                 checks;
    logic [CrcLen-1:0]                 ones_term;
    logic [NumRntis-1:0][RntiW-1:0]    rnti;
    logic [NumHyps-1:0]                hyp_valid;
    logic [NumHyps-1:0]                hyp_first;
  } crc_batch_t;

  // Final check of one job: one entry per hypothesis, an RNTI value reported once
  typedef struct packed {
    logic [NumHyps-1:0]            match;
    logic [NumHyps-1:0][SlotW-1:0] path;
    logic [NumHyps-1:0][PmW-1:0]   metric;
    logic [NumHyps-1:0][PmW-1:0]   margin;
    logic [NumHyps-1:0][AMax-1:0]  payload;
  } crc_final_t;

  // ------------------------------------------------------------------
  // Status records and descriptors
  // ------------------------------------------------------------------

  // Invalid-entry reasons
  typedef struct packed {
    logic pbch_form;
    logic cce_range;
    logic k_above_e;
    logic size_range;
    logic empty_mask;
    logic bad_al;
  } invalid_t;

  // 16-byte status record, bit 0 is the first bit in memory
  typedef struct packed {
    logic [31:0]         word3_reserved;
    logic [21:0]         word2_reserved;
    logic [NumSizes-1:0] size_screened;
    invalid_t            reason;
    logic [1:0]          prio;
    logic [1:0]          carrier;
    kind_e               kind;
    logic [2:0]          al;
    logic [CceW-1:0]     first_cce;
    logic [NumSizes-1:0] size_dropped;
    logic [NumSizes-1:0] size_early;
    logic [NumSizes-1:0] size_detected;
    logic [NumSizes-1:0] size_mask;
    logic [1:0]          word0_reserved;
    logic                not_walked;
    logic                lost_desc;
    logic                missing_cce;
    logic                invalid;
    outcome_e            outcome;
    logic [1:0]          entry_reserved;
    logic [EntryW-1:0]   entry;
    logic [SlotNumW-1:0] slot;
  } stat_rec_t;

  // Scheduler to result writer; a slot-end token follows the last record of every slot
  typedef struct packed {
    stat_kind_e kind;
    stat_rec_t  rec;
  } stat_req_t;

  // Compact descriptor as it waits in the result writer's queues
  typedef struct packed {
    logic [JobW-1:0]     job;
    logic [SlotNumW-1:0] slot;
    logic [EntryW-1:0]   entry;
    logic [CarrierW-1:0] carrier;
    logic [CceW-1:0]     first_cce;
    logic [2:0]          al;
    logic [SizeW-1:0]    a;
    kind_e               kind;
    logic [RntiIdxW-1:0] rnti_idx;
    logic [RntiW-1:0]    rnti;
    logic [PmW-1:0]      metric;
    logic [PmW-1:0]      margin;
    logic [SlotW-1:0]    path;
    logic [CycleW-1:0]   cycles;
    logic                et_enabled;
    list_e               list;
    logic                al_enabled;
    logic                escalated;
    logic [AMax-1:0]     payload;
  } desc_info_t;

  // Descriptor beat 0
  typedef struct packed {
    logic [9:0]          reserved_118;
    logic [JobW-1:0]     job;
    logic [3:0]          reserved_108;
    logic [PmW-1:0]      margin;
    logic [3:0]          reserved_92;
    logic [PmW-1:0]      metric;
    logic [RntiW-1:0]    rnti;
    logic [11:0]         reserved_52;
    kind_e               kind;
    logic [RntiIdxW-1:0] rnti_idx;
    logic [SizeW-1:0]    a;
    logic [4:0]          reserved_35;
    logic [2:0]          al;
    logic [CceW-1:0]     first_cce;
    logic [1:0]          carrier;
    logic [EntryW-1:0]   entry;
    logic [SlotNumW-1:0] slot;
  } desc_beat0_t;

  // Descriptor beat 3
  typedef struct packed {
    logic [99:0]       reserved_28;
    logic              escalated;
    logic              al_enabled;
    logic [4:0]        list;
    logic              et_enabled;
    logic              early_build;
    logic [SlotW-1:0]  path;
    logic [CycleW-1:0] cycles;
  } desc_beat3_t;

  // Per-slot counters, latched when a slot's end token is handed to the result writer
  typedef struct packed {
    logic [SlotNumW-1:0] slot;
    logic [15:0]         jobs_decoded;
    logic [15:0]         entries_merged;
    logic [15:0]         detected;
    logic [15:0]         early_term;
    logic [15:0]         dropped;
    logic [15:0]         invalid;
    logic [15:0]         missing_cce;
    logic [15:0]         escalated;
    logic [15:0]         screened;
  } slot_stats_t;

  // ------------------------------------------------------------------
  // Interrupt causes
  // ------------------------------------------------------------------

  localparam int unsigned IrqW = 6;
  localparam int unsigned IrqSlotDone = 0;
  localparam int unsigned IrqDescWritten = 1;
  localparam int unsigned IrqRingOverflow = 2;
  localparam int unsigned IrqBusError = 3;
  localparam int unsigned IrqStreamError = 4;
  localparam int unsigned IrqOverrun = 5;

  // ------------------------------------------------------------------
  // Register offsets (bytes)
  // ------------------------------------------------------------------

  localparam logic [ApbAddrW-1:0] RegId = 12'h000;
  localparam logic [ApbAddrW-1:0] RegBuild = 12'h004;
  localparam logic [ApbAddrW-1:0] RegCtrl = 12'h008;
  localparam logic [ApbAddrW-1:0] RegCommit = 12'h00C;
  localparam logic [ApbAddrW-1:0] RegTableCount = 12'h010;
  localparam logic [ApbAddrW-1:0] RegMarginThresh = 12'h014;
  localparam logic [ApbAddrW-1:0] RegStatus = 12'h01C;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 12'h020;
  localparam logic [ApbAddrW-1:0] RegIrqPending = 12'h024;
  localparam logic [ApbAddrW-1:0] RegSlotCount = 12'h028;
  localparam logic [ApbAddrW-1:0] RegBusErrStatus = 12'h02C;

  localparam logic [ApbAddrW-1:0] RegDescBaseLo = 12'h030;
  localparam logic [ApbAddrW-1:0] RegDescBaseHi = 12'h034;
  localparam logic [ApbAddrW-1:0] RegDescSizeLog = 12'h038;
  localparam logic [ApbAddrW-1:0] RegDescWrIdx = 12'h03C;
  localparam logic [ApbAddrW-1:0] RegDescRdIdx = 12'h040;
  localparam logic [ApbAddrW-1:0] RegStatBaseLo = 12'h050;
  localparam logic [ApbAddrW-1:0] RegStatBaseHi = 12'h054;
  localparam logic [ApbAddrW-1:0] RegStatSizeLog = 12'h058;
  localparam logic [ApbAddrW-1:0] RegStatWrIdx = 12'h05C;
  localparam logic [ApbAddrW-1:0] RegStatRdIdx = 12'h060;

  localparam logic [ApbAddrW-1:0] RegCntSlot = 12'h080;
  localparam logic [ApbAddrW-1:0] RegCntJobs = 12'h084;
  localparam logic [ApbAddrW-1:0] RegCntMerged = 12'h088;
  localparam logic [ApbAddrW-1:0] RegCntDetected = 12'h08C;
  localparam logic [ApbAddrW-1:0] RegCntEarly = 12'h090;
  localparam logic [ApbAddrW-1:0] RegCntDropped = 12'h094;
  localparam logic [ApbAddrW-1:0] RegCntInvalid = 12'h098;
  localparam logic [ApbAddrW-1:0] RegCntMissing = 12'h09C;

  localparam logic [ApbAddrW-1:0] RegErrFraming = 12'h0A0;
  localparam logic [ApbAddrW-1:0] RegErrStrobe = 12'h0A4;
  localparam logic [ApbAddrW-1:0] RegErrDescOvf = 12'h0A8;
  localparam logic [ApbAddrW-1:0] RegErrStatOvf = 12'h0AC;
  localparam logic [ApbAddrW-1:0] RegErrBus = 12'h0B0;
  localparam logic [ApbAddrW-1:0] RegErrSlotLost = 12'h0B4;
  localparam logic [ApbAddrW-1:0] RegCntEscalated = 12'h0B8;
  localparam logic [ApbAddrW-1:0] RegCntScreened = 12'h0BC;

  localparam logic [ApbAddrW-1:0] RegMstopBounds = 12'h0C0;
  localparam int unsigned MstopRegs = MstopSteps / 2;
  localparam logic [ApbAddrW-1:0] RegMstopTableBase = 12'h400;
  localparam int unsigned MstopTableStride = 'h40;
  localparam int unsigned GateThreshOffset = 'h20;
  localparam int unsigned ScreenThreshOffset = 'h24;

  localparam logic [ApbAddrW-1:0] RegEntryBase = 12'h100;
  localparam logic [ApbAddrW-1:0] RegCarrierBase = 12'h200;
  localparam int unsigned CarrierStride = 'h40;
  localparam logic [ApbAddrW-1:0] CarRnti0 = 12'h000;
  localparam logic [ApbAddrW-1:0] CarRntiValid = 12'h020;
  localparam logic [ApbAddrW-1:0] CarSizes = 12'h024;
  localparam logic [ApbAddrW-1:0] CarCceBase = 12'h028;
  localparam logic [ApbAddrW-1:0] CarCceCount = 12'h02C;

  // Aggregation level in CCEs for a valid code
  function automatic logic [4:0] al_cces(logic [2:0] al);
    return 5'd1 << al;
  endfunction

  // E for a valid aggregation level code
  function automatic logic [EW-1:0] al_e_bits(logic [2:0] al);
    return EW'(CceLlrs) << al;
  endfunction

endpackage
