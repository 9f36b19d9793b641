// Top-level testbench with a tally of what the block reports against what was transmitted
module tb_top_figures
  import hnd_pkg::*;
;

  localparam int MaxPoints = 8;
  localparam int DescBeatCount = 4;
  localparam int DescKindBit = 51;
  localparam int RecScreenedLsb = 70;

  // The case script, the bus models and the checks against the model
  tb_top u_tb ();

  // Transmitted frames by slot and entry, and what the block reported for each
  int               point      [longint];
  bit               noise      [longint];
  bit               pbch       [longint];
  logic [RntiW-1:0] rnti       [longint];
  int               size_a     [longint];
  logic [ AMax-1:0] payload    [longint];
  int               right      [longint];
  int               wrong      [longint];
  int               records    [longint];
  int               outcome    [longint];
  bit               screen_exp [longint];
  bit               screened   [longint];
  int               points = 0;

  function automatic longint frame_key(int slot, int entry);
    return longint'(slot) * 64 + longint'(entry);
  endfunction

  // One FRAME line a candidate, ending in the model's screen verdict
  initial begin
    string              path;
    string              line;
    int                 fd;
    int                 slot;
    int                 entry;
    int                 p;
    string              kind;
    logic   [RntiW-1:0] value;
    int                 a;
    logic   [ AMax-1:0] bits;
    int                 verdict;
    longint             key;
    if (!$value$plusargs("truth=%s", path)) $fatal(1, "no +truth=<file>");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() == 0 || line.getc(0) == "#") continue;
      if ($sscanf(
              line, "FRAME %d %d %d %s %h %d %h %d", slot, entry, p, kind, value, a, bits, verdict
          ) != 8) begin
        $fatal(1, "%s: bad line %s", path, line);
      end
      if (p < 0 || p >= MaxPoints || !(kind inside {"S", "P", "N"}) || !(verdict inside {0, 1}))
        $fatal(1, "%s: bad line %s", path, line);
      key = frame_key(slot, entry);
      point[key] = p;
      noise[key] = kind == "N";
      pbch[key] = kind == "P";
      rnti[key] = value;
      size_a[key] = a;
      payload[key] = bits;
      right[key] = 0;
      wrong[key] = 0;
      records[key] = 0;
      outcome[key] = -1;
      screen_exp[key] = verdict == 1;
      screened[key] = 0;
      if (p >= points) points = p + 1;
    end
    $fclose(fd);
    if (point.num() == 0) $fatal(1, "%s holds no frame", path);
  end

  // Every write burst, told apart by its length: four beats for a descriptor, one for a record
  logic [AxiDataW-1:0] beats[$];

  function automatic logic [AMax-1:0] desc_payload(logic [AxiDataW-1:0] beat1,
                                                   logic [AxiDataW-1:0] beat2, int a);
    logic [AMax-1:0] bits = '0;
    for (int i = 0; i < a && i < AMax; i++) begin
      bits[i] = i < 128 ? beat1[127-i] : beat2[255-i];
    end
    return bits;
  endfunction

  function automatic void take_descriptor(logic [AxiDataW-1:0] beat[DescBeatCount]);
    int                 slot = int'(beat[0][15:0]);
    int                 entry = int'(beat[0][21:16]);
    int                 a = int'(beat[0][47:40]);
    logic   [RntiW-1:0] value = beat[0][79:64];
    longint             key = frame_key(slot, entry);
    if (!point.exists(key))
      $fatal(1, "descriptor for slot %0d entry %0d, no frame sent there", slot, entry);
    if (!noise[key] && beat[0][DescKindBit] == pbch[key] && a == size_a[key] && value == rnti[key] &&
        desc_payload(
            beat[1], beat[2], a
        ) == payload[key]) begin
      right[key]++;
    end else begin
      wrong[key]++;
    end
  endfunction

  function automatic void take_record(logic [AxiDataW-1:0] word);
    int     slot = int'(word[15:0]);
    int     entry = int'(word[21:16]);
    longint key = frame_key(slot, entry);
    if (!point.exists(key))
      $fatal(1, "status record for slot %0d entry %0d, no frame sent there", slot, entry);
    records[key]++;
    outcome[key]  = int'(word[25:24]);
    screened[key] = word[RecScreenedLsb+:NumSizes] != '0;
    if (screened[key] != screen_exp[key]) begin
      $error("status record for slot %0d entry %0d: screened %0b, the truth file gives %0b", slot,
             entry, screened[key], screen_exp[key]);
    end
  endfunction

  always @(posedge u_tb.clk) begin
    if (u_tb.m_axi_wvalid && u_tb.m_axi_wready) begin
      beats.push_back(u_tb.m_axi_wdata);
      if (u_tb.m_axi_wlast) begin
        if (beats.size() == DescBeatCount) begin
          logic [AxiDataW-1:0] beat[DescBeatCount];
          foreach (beat[b]) beat[b] = beats[b];
          take_descriptor(beat);
        end else if (beats.size() == 1) begin
          take_record(beats[0]);
        end else begin
          $fatal(1, "write burst of %0d beats", beats.size());
        end
        beats.delete();
      end
    end
  end

  // Figures of the run, one line a point and kind; a frame is right only with exactly its DCI or
  // PBCH, reported with its own kind
  final begin
    int signal[MaxPoints];
    int errors[MaxPoints];
    int misses[MaxPoints];
    int noise_count[MaxPoints];
    int alarms[MaxPoints];
    int detected[MaxPoints];
    int early[MaxPoints];
    int signal_screened[MaxPoints];
    int noise_screened[MaxPoints];
    int unrecorded = 0;
    foreach (point[key]) begin
      int p;
      p = point[key];
      if (records[key] != 1) unrecorded++;
      if (noise[key]) begin
        noise_count[p]++;
        alarms[p] += wrong[key];
        detected[p] += int'(outcome[key] == OutDetected);
        early[p] += int'(outcome[key] == OutEarlyTerm);
        noise_screened[p] += int'(screened[key]);
      end else begin
        signal[p]++;
        errors[p] += int'(right[key] != 1 || wrong[key] != 0);
        misses[p] += wrong[key];
        signal_screened[p] += int'(screened[key]);
      end
    end
    for (int p = 0; p < points; p++) begin
      if (signal[p] != 0) begin
        $display("figures: signal point %0d frames %0d errors %0d wrong %0d", p, signal[p],
                 errors[p], misses[p]);
      end
      if (noise_count[p] != 0) begin
        $display("figures: noise point %0d decodes %0d false_alarms %0d detected %0d early %0d", p,
                 noise_count[p], alarms[p], detected[p], early[p]);
      end
      if (signal[p] != 0 || noise_count[p] != 0) begin
        $display("figures: screened point %0d frames %0d noise %0d", p, signal_screened[p],
                 noise_screened[p]);
      end
    end
    if (unrecorded != 0) $error("%0d frames without exactly one status record", unrecorded);
  end

endmodule
