// Case-file parsing and expected results of the top-level testbench
package tb_top_pkg;
  import hnd_pkg::*;

  typedef enum int {
    PacketPlain,
    PacketMid,
    PacketLast,
    PacketShort,
    PacketNoLast,
    PacketTuser
  } packet_kind_e;

  typedef struct {
    logic [CceW-1:0]                addr;
    logic [CceLlrs-1:0][LlrInW-1:0] llr;
    packet_kind_e                   kind;
    int                             beats;
    logic [CceW-1:0]                addr2;
  } packet_t;

  typedef enum int {
    JobUnknown,
    JobCompleted,
    JobDropped
  } job_state_e;

  // What the live-register rule demands of a decode or match that met a write
  typedef enum int {
    LiveEither,
    LiveOld,
    LiveNew
  } live_class_e;

  localparam int LiveClasses = 3;

  // Per-slot counters, CNT_SLOT to CNT_ESCALATED and then CNT_SCREENED
  localparam int CntRegs = 10;
  localparam int CntScreened = 9;
  typedef int counters_t[CntRegs];
  localparam longint NoBound = 64'sh3FFF_FFFF_FFFF_FFFF;

  // Kind bits of a descriptor (beat 0) and of a status record
  localparam int DescKindBit = 51;
  localparam int RecKindBit = 59;

  function automatic string live_name(live_class_e value);
    case (value)
      LiveOld: return "old required";
      LiveNew: return "new required";
      default: return "either";
    endcase
  endfunction

  function automatic longint earliest(longint a, longint b);
    return a < b ? a : b;
  endfunction

  class job_exp_t;
    int          id;
    int          written_descs;
    // A job that the pre-screen retires, with the key that a descriptor of it would carry
    bit          screened          = 1'b0;
    int          key_carrier;
    int          key_cce;
    int          key_al;
    int          key_a;
    job_state_e  state             = JobUnknown;
    int          next_desc         = 0;
    int          hw                = -1;
    // Slots that met a live-register write: expected descriptors per setting, which settings
    // the descriptors seen so far fit, the et_enabled values seen, and the earliest write
    // cycle from which the rule demands the old value for the job
    int          written_by    [2] = '{0, 0};
    bit          fits          [2] = '{1'b1, 1'b1};
    int          et_seen           = 0;
    longint      decode_bound      = NoBound;
    live_class_e live              = LiveEither;
    int          allowed           = 3;
    bit          telling           = 1'b0;
  endclass

  class desc_exp_t;
    int           job;
    bit           written;
    bit           maybe_lost     = 1'b0;
    int           setting        = -1;
    int           order;
    logic [127:0] beat      [4];
    bit           used           = 1'b0;
  endclass

  class rec_exp_t;
    int            entry;
    bit            written;
    int            jobs    [$];
    string         kinds   [$];
    logic  [ 15:0] masks   [$];
    logic  [127:0] words   [$];
    logic  [127:0] seen;

    function logic [127:0] word_of(logic [15:0] mask);
      foreach (masks[a]) if (masks[a] == mask) return words[a];
      $fatal(1, "entry %0d has no alternative for mask %h", entry, mask);
      return '0;
    endfunction
  endclass

  class slot_exp_t;
    int        number;
    int        count;
    string     mode;
    job_exp_t  jobs           [$];
    desc_exp_t descs          [$];
    rec_exp_t  recs           [$];
    int        lost_descs          = 0;
    int        et_old              = -1;
    string     switch_reg          = "";
    bit        et_switch           = 1'b0;
    bit        not_walked_seen     = 1'b0;
    int        seen_outcome   [4]  = '{0, 0, 0, 0};
    int        seen_invalid        = 0;
    int        seen_missing        = 0;
    int        seen_not_walked     = 0;

    // Per-slot counters expected, and the bounds of a CNTRANGE line
    counters_t cnt;
    counters_t cnt_lo;
    counters_t cnt_hi;

    function job_exp_t find_job(int id);
      foreach (jobs[k]) begin
        if (jobs[k].id == id) return jobs[k];
      end
      $fatal(1, "slot %0d has no job %0d in the case file", number, id);
      return null;
    endfunction

    // The design numbers its jobs itself, so we only ask for a one-to-one mapping
    function void bind_job(job_exp_t job, int hw);
      if (job.hw >= 0) begin
        if (job.hw != hw)
          $fatal(1, "slot %0d job %0d reported as job %0d and %0d", number, job.id, job.hw, hw);
        return;
      end
      foreach (jobs[k]) begin
        if (jobs[k] != job && jobs[k].hw == hw) begin
          $fatal(1, "slot %0d jobs %0d and %0d both reported as job %0d", number, jobs[k].id,
                 job.id, hw);
        end
      end
      job.hw = hw;
    endfunction

    function void count_record(logic [127:0] word);
      seen_outcome[word[25:24]]++;
      seen_invalid += int'(word[26]);
      seen_missing += int'(word[27]);
      seen_not_walked += int'(word[29]);
    endfunction

    // An engine decoded the job, so a screened job is not counted
    function int jobs_completed();
      int n = 0;
      foreach (jobs[k]) n += int'(jobs[k].state == JobCompleted && !jobs[k].screened);
      return n;
    endfunction

    function int jobs_screened();
      int n = 0;
      foreach (jobs[k]) n += int'(jobs[k].state == JobCompleted && jobs[k].screened);
      return n;
    endfunction

    // The screened job whose key a descriptor names, or null
    function job_exp_t screened_job(logic [127:0] beat0);
      foreach (jobs[k]) begin
        if (jobs[k].screened && int'(beat0[23:22]) == jobs[k].key_carrier &&
            int'(beat0[31:24]) == jobs[k].key_cce && int'(beat0[34:32]) == jobs[k].key_al &&
            int'(beat0[47:40]) == jobs[k].key_a)
          return jobs[k];
      end
      return null;
    endfunction

    // Descriptors of a job that the ring lacks, where the slot met a full ring
    function int lost_of(int id);
      int n = 0;
      foreach (descs[d]) n += int'(descs[d].job == id && descs[d].maybe_lost && !descs[d].used);
      return n;
    endfunction

    // An entry's lost_desc counts only descriptors of its own kind
    function bit record_lost(rec_exp_t rec, bit kind);
      foreach (rec.jobs[k]) begin
        foreach (descs[d]) begin
          if (descs[d].job == rec.jobs[k] && descs[d].maybe_lost && !descs[d].used &&
              descs[d].beat[0][DescKindBit] == kind)
            return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function bit descs_differ(job_exp_t job);
      if (job.written_by[0] != job.written_by[1]) return 1'b1;
      foreach (descs[d]) begin
        if (descs[d].job != job.id || !descs[d].written || descs[d].setting != 0) continue;
        foreach (descs[e]) begin
          if (descs[e].job == job.id && descs[e].written && descs[e].setting == 1 &&
              descs[e].order == descs[d].order && descs[e].beat != descs[d].beat)
            return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // The record of rec changes with the setting of its job k
    function bit record_differs(rec_exp_t rec, int k);
      foreach (rec.masks[a]) begin
        if (!rec.masks[a][k] && rec.words[a] != rec.word_of(rec.masks[a] | (16'(1) << k)))
          return 1'b1;
      end
      return 1'b0;
    endfunction

    // Narrows each job's allowed settings to those that some allowed record of each of its
    // entries supports, until nothing changes
    function void narrow_by_records();
      bit changed;
      do begin
        changed = 1'b0;
        foreach (recs[r]) begin
          rec_exp_t rec = recs[r];
          int       support       [$];
          if (!rec.written || rec.jobs.size() == 0) continue;
          foreach (rec.jobs[k]) support.push_back(0);
          foreach (rec.words[a]) begin
            bit fits_all = rec.words[a] == rec.seen;
            foreach (rec.jobs[k]) begin
              job_exp_t job = find_job(rec.jobs[k]);
              if (!job.allowed[rec.masks[a][k]]) fits_all = 1'b0;
            end
            if (!fits_all) continue;
            foreach (rec.jobs[k]) support[k] |= 1 << rec.masks[a][k];
          end
          foreach (rec.jobs[k]) begin
            job_exp_t job = find_job(rec.jobs[k]);
            if ((job.allowed & support[k]) != job.allowed) begin
              job.allowed &= support[k];
              changed = 1'b1;
            end
          end
        end
      end while (changed);
    endfunction
  endclass

  class check_t;
    slot_exp_t        slots      [$];
    logic      [15:0] stat_wr;
    int               desc_wr;
    int               desc_model;
    bit               measure;
    int               irq;
    int               irq_care;
    int               errs       [5];
  endclass

  // Tokens of one line
  function automatic void split(string line, ref string toks[$]);
    string tok = "";
    toks.delete();
    for (int i = 0; i < line.len(); i++) begin
      byte c = line.getc(i);
      if (c == " " || c == "\n" || c == "\r" || c == "\t") begin
        if (tok.len() != 0) toks.push_back(tok);
        tok = "";
      end else begin
        tok = {tok, string'(c)};
      end
    end
    if (tok.len() != 0) toks.push_back(tok);
  endfunction

  function automatic logic [127:0] hex128(string tok);
    logic [127:0] value = '0;
    for (int i = 0; i < tok.len(); i++) begin
      byte c = tok.getc(i);
      logic [3:0] digit;
      if (c >= "0" && c <= "9") digit = 4'(c - "0");
      else if (c >= "a" && c <= "f") digit = 4'(c - "a" + 10);
      else if (c >= "A" && c <= "F") digit = 4'(c - "A" + 10);
      else $fatal(1, "bad hex digit in %s", tok);
      value = {value[123:0], digit};
    end
    return value;
  endfunction

  function automatic packet_t make_packet(logic [31:0] addr, string llrs, packet_kind_e kind,
                                          int beats, logic [31:0] addr2 = '0);
    packet_t packet;
    if (llrs.len() != 2 * CceLlrs) $fatal(1, "packet for %0d has %0d hex digits", addr, llrs.len());
    packet.addr = CceW'(addr);
    for (int n = 0; n < CceLlrs; n++) begin
      packet.llr[n] = LlrInW'(llrs.substr(2 * n, 2 * n + 1).atohex());
    end
    packet.kind  = kind;
    packet.beats = beats;
    packet.addr2 = CceW'(addr2);
    return packet;
  endfunction

  // The expected-result block that follows a CHECK line
  function automatic check_t read_check(int fd, string head[$], ref int line_no);
    check_t    chk = new();
    slot_exp_t slot;
    rec_exp_t  rec;
    string     line;
    string     toks        [$];
    int        orders      [int];

    chk.stat_wr = 16'(head[2].atohex());
    chk.desc_wr = head[3] == "-1" ? -1 : int'(head[3].atohex());
    chk.desc_model = head.size() > 5 ? int'(head[5].atohex()) : chk.desc_wr;
    chk.measure = head[4].atoi() != 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      line_no++;
      split(line, toks);
      if (toks.size() == 0) continue;
      case (toks[0])
        "SLOT": begin
          slot = new();
          slot.number = toks[1].atoi();
          slot.count = toks[2].atoi();
          slot.mode = toks[3];
          chk.slots.push_back(slot);
          orders.delete();
        end
        "JOB": begin
          job_exp_t job = new();
          job.id = toks[1].atoi();
          job.written_descs = 0;
          if (toks.size() > 3) begin
            if (toks[3] != "S" || toks.size() != 8) $fatal(1, "line %0d: bad JOB line", line_no);
            job.screened = 1'b1;
            job.key_carrier = toks[4].atoi();
            job.key_cce = toks[5].atoi();
            job.key_al = toks[6].atoi();
            job.key_a = toks[7].atoi();
          end
          slot.jobs.push_back(job);
        end
        "DESC": begin
          desc_exp_t desc = new();
          desc.job = toks[1].atoi();
          desc.written = toks[2].atoi() != 0;
          desc.maybe_lost = toks[2].atoi() == 2;
          for (int b = 0; b < 4; b++) desc.beat[b] = hex128(toks[3+b]);
          if (toks.size() > 7) begin
            if (toks[7] != "E0" && toks[7] != "E1")
              $fatal(1, "line %0d: setting %s", line_no, toks[7]);
            desc.setting = toks[7] == "E1";
          end
          if (desc.written) begin
            job_exp_t job = slot.find_job(desc.job);
            if (desc.setting >= 0) begin
              desc.order = job.written_by[desc.setting];
              job.written_by[desc.setting]++;
            end else begin
              desc.order = job.written_descs;
              job.written_descs++;
            end
          end
          slot.descs.push_back(desc);
        end
        "LOSTDESC": slot.lost_descs = toks[1].atoi();
        "ETSWITCH": begin
          slot.et_old = toks[1].atoi();
          slot.switch_reg = "CTRL";
          slot.et_switch = 1'b1;
        end
        "SWITCH": begin
          slot.et_old = 0;
          slot.switch_reg = toks[1];
        end
        "REC": begin
          int njobs = toks[3].atoi();
          rec = new();
          rec.entry = toks[1].atoi();
          rec.written = toks[2].atoi() != 0;
          for (int k = 0; k < njobs; k++) rec.jobs.push_back(toks[4+k].atoi());
          slot.recs.push_back(rec);
        end
        "ALT": begin
          rec.kinds.push_back(toks[1]);
          rec.masks.push_back(16'(toks[2].atohex()));
          rec.words.push_back(hex128(toks[3]));
        end
        "CNT": begin
          // Cases written before the pre-screen give nine counters, and CNT_SCREENED is then
          // taken from the screened bits of the slot's records
          if (toks.size() != CntRegs && toks.size() != CntRegs + 1)
            $fatal(1, "line %0d: %0d counters", line_no, toks.size() - 1);
          for (int n = 0; n < CntRegs; n++) begin
            slot.cnt[n] = n + 1 < toks.size() ? toks[1+n].atoi() : -1;
          end
        end
        "CNTRANGE": begin
          slot.cnt_lo[toks[1].atoi()] = toks[2].atoi();
          slot.cnt_hi[toks[1].atoi()] = toks[3].atoi();
        end
        "ENDSLOT": ;
        "IRQ": begin
          chk.irq = toks[1].atohex();
          chk.irq_care = toks[2].atohex();
        end
        "ERRS": for (int n = 0; n < 5; n++) chk.errs[n] = toks[1+n].atoi();
        "ENDCHECK": return chk;
        default: $fatal(1, "line %0d: %s inside a CHECK block", line_no, toks[0]);
      endcase
    end
    $fatal(1, "case file ends inside a CHECK block");
    return chk;
  endfunction

endpackage
