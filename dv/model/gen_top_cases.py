"""Writes the top-level case files dv/tests/cases/top_<case>.txt from fixed seeds.

A case file is a script that the top-level testbench runs line by line. Tokens are
separated by single spaces, numbers are hex without 0x unless marked dec, and lines
starting with # are comments. The first line says which generator wrote the file.

  CASE <name>
  BUS <aw_busy dec> <w_busy dec> <b_delay dec> <gap dec> <apb_gap dec>
      Bus and stream behaviour from here on: percent of cycles with AWREADY low, with
      WREADY low, the largest B delay in cycles, percent of stream cycles with TVALID
      low between beats, and the largest idle gap between APB accesses.
  WATCHDOG <cycles dec>       Bound on the whole run.
  W <reg> <i dec> <j dec> <value> <err 0|1> [<strobe>]
      APB write of a register named as in the register header (HND_REG_<reg>, or
      HND_REG_<reg>(i) and HND_REG_<reg>(i, j) for tables, RAW = offset i), with the
      expected PSLVERR. PSTRB is the given strobe, or all four lanes without one.
  R <reg> <i dec> <j dec> <expected> <mask> <err 0|1>
      APB read, compared under the mask.
  CCE <addr> <llrs>           Queue one packet for the stream driver. llrs is 216 hex
                              digits, two per LLR (6-bit code), LLR 0 first.
  CCEX <addr> <kind> <beats dec> <llrs>
      A packet that meets a strobe. kind MID: the strobe is given once <beats> beats
      are accepted, and the rest follows after the turn. kind LAST: the strobe is given
      in the cycle that the TLAST beat is offered.
  CCEBAD <addr> <kind> <beat dec> <addr2> <llrs>
      A packet with a framing error. kind SHORT: TLAST on <beat> (below 6), and the
      packet ends there. kind NOLAST: seven beats without TLAST. kind TUSER: TUSER is
      <addr2> from <beat> on. addr2 is ignored unless kind is TUSER.
  SYNC                        Wait until the stream queue is empty.
  IDLE <cycles dec>           Wait.
  STROBE <length dec>         Slot strobe held for length cycles.
  STROBEW <reg> <i dec> <j dec> <value>
      Strobe whose cycle is the access cycle of this APB write.
  STROBEA <reg> <i dec> <j dec> <value>
      Strobe in the cycle after the access cycle of this APB write.
  WAT <reg> <i dec> <j dec> <value> <offset dec> [<err 0|1>]
      APB write whose access cycle is offset cycles after the last strobe cycle (3 or
      more), with the expected PSLVERR (low without the token).
  WAITIDLE                    Read STATUS until CFG_IDLE is set.
  LIVECLASSES <class...>
      Classes of the live-register rule (new, old, either) that the case must fill. At
      the end each named class must hold a descriptor and a job whose results differ
      between the old and the new value.
  AWHOLD <0|1>                Hold AWREADY low from now on, or release it.
  SLVERR <count dec>          The next count write responses are SLVERR.
  RESET <addr> <llrs> [<when> <tail 0|1> <reg> <value>]
      Reset in the middle of whatever runs. when NOW (the default) resets at once,
      BURST once a write burst has some but not all of its W beats accepted, and
      PACKET once a stream packet has two or three of its beats accepted. With tail 1
      the stream goes on after the reset with the rest of the packet that the reset
      cut, and otherwise its queue is emptied. reg (- for none) names a register
      whose APB write is in its access phase when the reset is asserted and is held
      until PREADY. In the first cycle after the reset ends a stream packet for addr
      (after the tail), an APB read of ID (after the held write) and a slot strobe
      are offered.
  CHECK <slots dec> <stat_wr> <desc_wr|-1> <measure 0|1> [<model desc_wr>]
      Wait until STAT_WR_IDX reaches stat_wr, the bus is idle and SLOT_DONE is pending,
      then read both rings from the memory model and compare with the block below.
      desc_wr is -1 when a slot's jobs may be dropped by a strobe, and the model's own
      count (every such job dropped) then follows measure. With measure 1 the
      cycles from the last strobe to the last status record and the largest decode
      cycles field are printed.
    SLOT <number dec> <count dec> <mode> <jobs dec> <descs dec>
        mode W (walked), C (cut by a strobe), N (closed), L (lost).
    JOB <id dec> <descs dec> [S <carrier dec> <first_cce dec> <al dec> <a dec>]
        With S the screen retires the job, and no descriptor may name its key.
    DESC <job dec> <written 0|1|2> <beat0> <beat1> <beat2> <beat3> [<setting E0|E1>]
        Beats as 32 hex digits. The job field of beat 0 and the cycles field of beat 3
        are not compared (the job numbering is checked for consistency only).
        written 2: written unless lost at a full ring (see LOSTDESC). A setting names
        the ET_ENABLE value that the descriptor is expected under (see ETSWITCH), or
        the old (E0) or new (E1) register value (see SWITCH).
    LOSTDESC <count dec>
        count descriptors of the slot are lost at a full ring, which ones is open.
        The lost_desc bit of each record is then compared against the descriptors
        that the ring really lacks.
    ETSWITCH <old 0|1>
        CTRL.ET_ENABLE was written once after the strobe of the slot, the only
        strobe since the previous check. Each job ran with one value. The testbench
        places the write, the strobe and the job's descriptors and records at the
        ports and demands the new value, the old one or either, as the live-register
        rule of the interface specification gives them.
    SWITCH <reg>
        MARGIN_THRESH was written in the same way. As for ETSWITCH, with setting 0
        for the old value and 1 for the new.
    REC <entry dec> <written 0|1> <jobs dec> <job ids dec...> <alts dec>
    ALT <kind C|N|E> <mask> <record>
        One allowed record. Kind C: the jobs whose bit is set in mask were dropped,
        the others completed as the model says. Kind N: not walked, and every later
        entry of the slot must be N as well. Kind E: bit k of mask is the setting
        that the entry's job k ran with.
    CNT <slot> <jobs> <merged> <detected> <early> <dropped> <invalid> <missing> <escalated> [<screened>]
        Per-slot counters (dec), compared when CNT_SLOT names this slot. -1: count from
        the records seen, -2: not compared. CNT_SCREENED is given, and read, once the case
        has written a SCREEN_THRESH entry or CTRL with SCREEN_ENABLE set.
    ENDSLOT
  IRQ <expected> <care>       IRQ_PENDING bits that the model predicts. DESC_WRITTEN
                              and BUS_ERROR come from what the testbench saw, and
                              OVERRUN is also set by any dropped or not-walked record.
  ERRS <framing> <strobe> <desc_ovf> <stat_ovf> <slot_lost> (dec)
  ENDCHECK
  END
"""
import argparse
import copy
import pathlib

import numpy as np

from . import adaptive
from .candidate import (PBCH_A, noise_only, pbch_transmit_bits, qpsk_channel, quantize, random_payload,
                        transmit_bits)
from .code import build_code, rate_recover, set_n_max_log
from .decoder import (LIST_SIZE, MSTOP_BOUNDS_RESET, MSTOP_ENTRY_MAX, MSTOP_STEPS, MSTOP_TABLE_COUNT,
                      MSTOP_TABLE_OFF, MSTOP_TABLE_RESET, MSTOP_TABLES_RESET, DecodeJob, decode, mstop_code_class,
                      mstop_table_index, ones_term)
from .sched import OUT_DETECTED, OUT_EARLY, SCREEN_THRESH_MAX, SCREEN_THRESH_RESET, cce_energy
from .top_model import (CLOSED, CTRL_AL_ENABLE, CTRL_ENABLE, CTRL_ET_ENABLE, CTRL_SCREEN_ENABLE, CUT,
                        GATE_ENTRIES_RESET, IRQ_OVERRUN, IRQ_RING_OVERFLOW, IRQ_SLOT_DONE, IRQ_STREAM_ERROR, LOST,
                        APB_ADDR_MASK, ID_VALUE, MSTOP_REGS, NUM_CARRIERS, STATIC_REGS, STATUS_CFG_IDLE, WALKED, TopModel, entry_word,
                        desc_kind, gate_rule, pbch_word, register_access, register_at, tables_key)

ROOT = pathlib.Path(__file__).resolve().parents[2]
CASES = ROOT / "dv" / "tests" / "cases"
GENERATOR = "dv/model/gen_top_cases.py"

AL_CODE = {1: 0, 2: 1, 4: 2, 8: 3, 16: 4}
NOISE_ESN0 = 0.0
DCI_ESN0 = 10.0
DESC_BASE = 0x01_0004_0000
STAT_BASE = 0x00_0008_0000
MODE_LETTER = {"walked": "W", CUT: "C", CLOSED: "N", LOST: "L"}
# DCIs that the metric stop ends only with early termination on: the metric-stop table of
# the case and the Es/N0 steps tried, best first
ET_SWITCH_MSTOP = (0x040,) * MSTOP_STEPS
ET_SENSITIVE_ESN0 = (2.0, 1.0, 0.0, -1.0)
ET_SENSITIVE_TRIES = 12
# Write cycles after the strobe of a live-register switch: the latest cycle at which every
# job must see ET_ENABLE, AL_ENABLE or MARGIN_THRESH, which an engine latches when it takes
# the job. The mid-slot cycles of the release 1.1 cases were picked from a run of that
# default build so that one write lands exactly on the old-value limit of a decode or match
# whose results tell the values apart, and in margin_switch a second one two cycles before
# such a limit.
SWITCH_EARLY_DECODE = 3
ET_SWITCH_MID = (600, 947)
MSTOP_SWITCH_MID = (1399, 2000)
MARGIN_SWITCH_MID = (1958, 2021)
# Metric stop that only MSTOP_TABLE[7] (steps 14 and 15) arms, so that one register write
# turns it on or off, and the Es/N0 steps tried for DCIs that only the armed stop ends
MSTOP_SWITCH_REG = 7
MSTOP_SWITCH_ENTRY = 0x040
MSTOP_SWITCH_ARMED = MSTOP_SWITCH_ENTRY | MSTOP_SWITCH_ENTRY << 16
MSTOP_SWITCH_OFF = MSTOP_ENTRY_MAX | MSTOP_ENTRY_MAX << 16
MSTOP_SENSITIVE_ESN0 = (2.0, 1.0)
# Level whose table mstop_level_switch rewrites (AL4), the mid-slot write cycles, and the
# Es/N0 steps tried at each aggregation level of the case
LEVEL_SWITCH_CODE = 2
LEVEL_SWITCH_MID = (1399, 2000)
LEVEL_SENSITIVE_ESN0 = {4: MSTOP_SENSITIVE_ESN0, 8: (-1.0, -2.0, -3.0)}
# A margin threshold between the margins of the A = 24 DCIs (about 200 and up) and those of
# the other sizes (about 130 and below) at DCI_ESN0
MARGIN_SWITCH_HIGH = 0x0C0
TWO_MATCH_TRIES = 200


def llr_text(llrs):
    return "".join(f"{int(v) & 0x3F:02x}" for v in llrs)


def hex128(value):
    return f"{value:032x}"


# Build the expected values are for: the default build unless --build says otherwise. The
# reduced build is the one-engine top at N_MAX = 128 that the gate-level run simulates.
# (engines, fast nodes, early termination, log2 N_MAX, adaptive list)
BUILDS = {"default": (2, True, True, 9, True), "no_fast": (2, False, True, 9, True),
          "one_engine": (1, True, True, 9, True), "no_et": (2, True, False, 9, True),
          "no_al": (2, True, True, 9, False), "reduced": (1, True, True, 7, True)}
BUILD = dict(name="default", engines=2, fast=True, early=True, nmax_log=9, adaptive=True)


def adaptive_built():
    """The adaptive list as built: a plain build leaves it out whatever its parameter says."""
    return BUILD["adaptive"] and BUILD["fast"]


def build_value():
    return (BUILD["engines"] | int(BUILD["fast"]) << 4 | int(BUILD["early"]) << 5 | int(adaptive_built()) << 6
            | BUILD["nmax_log"] << 8)


class Case:
    def __init__(self, name, seed):
        self.name = name
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.model = TopModel(fast=BUILD["fast"], early_build=BUILD["early"], adaptive_build=BUILD["adaptive"])
        option = "" if BUILD["name"] == "default" else f" --build {BUILD['name']}"
        self.lines = [f"# generated by {GENERATOR}{option} (case {name}, seed {seed})", f"CASE {name}"]
        # The block leaves reset idle, and a static write is made only where the script knows it is
        self.idle_known = True
        # Cases that never turn the screen on keep the nine counters of release 1.2
        self.screen_counted = False
        self.r("BUILD", build_value())

    # script
    def bus(self, aw=0, w=0, b=0, gap=0, apb=0):
        self.lines.append(f"BUS {aw} {w} {b} {gap} {apb}")

    def watchdog(self, cycles):
        self.lines.append(f"WATCHDOG {cycles}")

    def w(self, reg, i=0, j=0, value=0, err=None, strobe=0xF):
        """A write, whose PSLVERR the model decides. err, where given, is what the caller means
        the write to show, and the model must agree."""
        refused = int(not self.model.write(reg, i, j, value, strobe))
        assert err is None or err == refused, f"write of {reg}: PSLVERR {refused} from the model, {err} meant"
        err = refused
        if reg in STATIC_REGS:
            assert err or self.idle_known or self.model.enable, "a static write must follow WAITIDLE"
        self.lines.append(f"W {reg} {i} {j} {value:x} {err}" + ("" if strobe == 0xF else f" {strobe:x}"))
        if reg == "CTRL" and not err and value & 1:
            self.idle_known = False
        if not err:
            self.note_screen(reg, value)
        return not err

    def note_screen(self, reg, value):
        """CNT_SCREENED is compared once the case has written a screen threshold or set the enable."""
        self.screen_counted |= reg == "SCREEN_THRESH" or reg == "CTRL" and bool(value & CTRL_SCREEN_ENABLE)

    def ctrl_word(self, enable=None, et=None, al=None, screen=False):
        """CTRL with the given fields, the others as the model holds them now. The adaptive-list
        bit is written as software would, also where the build ignores it. SCREEN_ENABLE is
        written only where a case asks for it, so the cases of earlier releases keep CTRL = 3
        and the screen off."""
        model = self.model
        enable = model.enable if enable is None else enable
        et = model.et_enable if et is None else et
        al = model.al_enable if al is None else al
        return (CTRL_ENABLE * bool(enable) | CTRL_ET_ENABLE * bool(et) | CTRL_AL_ENABLE * bool(al)
                | CTRL_SCREEN_ENABLE * bool(screen))

    def wait_idle(self):
        assert self.model.cfg_idle(), "WAITIDLE while the model holds work or the block is enabled"
        self.lines.append("WAITIDLE")
        self.idle_known = True

    def tables(self, tables=None, bounds=None, gate=None, screen=None):
        """Static configuration written while the block is idle, only the registers that change."""
        assert self.model.cfg_idle()
        for t, entry in enumerate(gate or ()):
            if entry != self.model.static_value("GATE_THRESH", t):
                self.w("GATE_THRESH", t, value=entry)
        for t, entry in enumerate(screen or ()):
            if entry != self.model.static_value("SCREEN_THRESH", t):
                self.w("SCREEN_THRESH", t, value=entry)
        if bounds is not None:
            value = sum(b << (8 * n) for n, b in enumerate(bounds))
            if value != self.model.static_value("MSTOP_BOUNDS"):
                self.w("MSTOP_BOUNDS", value=value)
        for t, table in enumerate(tables or ()):
            for i in range(MSTOP_REGS):
                value = mstop_pair(table, i)
                if value != self.model.static_value("MSTOP_TABLE", t, i):
                    self.w("MSTOP_TABLE", t, i, value)

    def r(self, reg, expected, i=0, j=0, mask=0xFFFFFFFF, err=0):
        self.lines.append(f"R {reg} {i} {j} {expected & mask:x} {mask:x} {err}")

    def cce(self, addr, llrs):
        assert len(llrs) == 108
        self.lines.append(f"CCE {addr:x} {llr_text(llrs)}")
        self.model.packet(addr, llrs)

    def sync(self):
        self.lines.append("SYNC")

    def deliver(self, data):
        """Every CCE of data in a random order, then a sync."""
        for addr in sorted(data, key=lambda _: self.rng.random()):
            self.cce(addr, data[addr])
        self.sync()

    def idle(self, cycles):
        self.lines.append(f"IDLE {cycles}")

    def strobe(self, state="idle", length=1):
        self.lines.append(f"STROBE {length}")
        self.idle_known &= not self.model.enable
        self.model.strobe(state)
        for _ in range(length - 1):
            self.model.strobe_error()

    def timed_write(self, reg, i, value, offset, j=0):
        """A write in cycle T + offset of the turn that the last strobe started. The turn's slot
        is still decoding then, so a static register answers PSLVERR."""
        err = int(not self.model.write(reg, i, j, value))
        assert err or reg not in STATIC_REGS
        if not err:
            self.note_screen(reg, value)
        self.lines.append(f"WAT {reg} {i} {j} {value:x} {offset}" + (" 1" if err else ""))

    def cnt_wait(self, number, limit=20000):
        """Wait for the per-slot counters of slot number and keep them for the next check."""
        self.lines.append(f"CNTWAIT {number} {limit}")

    def live_classes(self, *names):
        self.lines.append("LIVECLASSES " + " ".join(names))

    def strobe_write(self, reg, i, j, value, state="idle"):
        assert reg not in STATIC_REGS
        self.note_screen(reg, value)
        self.lines.append(f"STROBEW {reg} {i} {j} {value:x}")
        self.idle_known = False
        self.model.strobe(state, write=(reg, i, j, value))

    def write_before_strobe(self, reg, i, j, value, state="idle"):
        """A write whose access cycle is the cycle before the strobe, so the turn takes it."""
        assert reg not in STATIC_REGS
        self.note_screen(reg, value)
        self.lines.append(f"STROBEA {reg} {i} {j} {value:x}")
        self.idle_known = False
        assert self.model.write(reg, i, j, value)
        self.model.strobe(state)

    def straddle(self, addr, llrs, beats, state="idle"):
        self.lines.append(f"CCEX {addr:x} MID {beats} {llr_text(llrs)}")
        self.model.straddle(addr)
        self.model.strobe(state)

    def last_beat_strobe(self, addr, llrs, state="idle"):
        self.lines.append(f"CCEX {addr:x} LAST 6 {llr_text(llrs)}")
        self.model.packet(addr, llrs)
        self.model.strobe(state)

    def bad_cce(self, addr, llrs, kind, beat=0, addr2=0):
        self.lines.append(f"CCEBAD {addr:x} {kind} {beat} {addr2:x} {llr_text(llrs)}")
        self.model.packet(addr, llrs, good=False)

    def dropped_cce(self, addr, llrs):
        """A whole packet that the block drops while it resynchronizes."""
        self.lines.append(f"CCE {addr:x} {llr_text(llrs)}")

    def awhold(self, on):
        self.lines.append(f"AWHOLD {int(on)}")

    def slverr(self, count):
        self.lines.append(f"SLVERR {count}")

    def reset(self, addr, llrs, when="NOW", tail=False, hold=None):
        extra = ""
        if when != "NOW" or tail or hold:
            reg, value = hold if hold else ("-", 0)
            extra = f" {when} {int(tail)} {reg} {value:x}"
        self.lines.append(f"RESET {addr:x} {llr_text(llrs)}{extra}")
        self.model.reset()
        self.idle_known = True
        if hold:
            self.model.write(hold[0], 0, 0, hold[1])
        if tail:
            # the rest of the cut packet is short of beat 6, so it is one bad packet
            self.model.errors["framing"] += 1
            self.model.stream_error = True
        self.model.packet(addr, llrs)

    # configuration helpers
    def rings(self, desc_log=8, stat_log=9):
        self.w("DESC_BASE_LO", value=DESC_BASE & 0xFFFFFFFF)
        self.w("DESC_BASE_HI", value=DESC_BASE >> 32)
        self.w("DESC_SIZE_LOG", value=desc_log)
        self.w("STAT_BASE_LO", value=STAT_BASE & 0xFFFFFFFF)
        self.w("STAT_BASE_HI", value=STAT_BASE >> 32)
        self.w("STAT_SIZE_LOG", value=stat_log)

    def start(self, et=True, irq=0x3F, margin=None, mstop=None, bounds=None, al=None, gate=None, screen=False,
              screen_thresh=None):
        """Settings and the enable. mstop is one table for all twenty or a list of twenty, gate a
        list of twenty gate entries, al the adaptive-list enable (as after reset without it),
        screen the pre-screen enable and screen_thresh a list of twenty screen thresholds."""
        if margin is not None:
            self.w("MARGIN_THRESH", value=margin)
        if mstop is not None and len(mstop) == MSTOP_STEPS and not isinstance(mstop[0], (tuple, list)):
            mstop = [mstop] * MSTOP_TABLE_COUNT
        self.tables(mstop, bounds, gate, screen_thresh)
        self.w("IRQ_ENABLE", value=irq)
        self.w("CTRL", value=self.ctrl_word(enable=True, et=et, al=al, screen=screen))

    def carrier(self, c, rntis, valid, sizes, base, count):
        for j, value in enumerate(rntis):
            self.w("CAR_RNTI", c, j, value)
        self.w("CAR_RNTI_VALID", c, value=valid)
        self.w("CAR_SIZES", c, value=sum(a << (8 * p) for p, a in enumerate(sizes)))
        self.w("CAR_CCE_BASE", c, value=base)
        self.w("CAR_CCE_COUNT", c, value=count)

    def table(self, entries, commit=True):
        for i, word in enumerate(entries):
            self.w("ENTRY", i, value=word)
        self.w("TABLE_COUNT", value=len(entries))
        if commit:
            self.w("COMMIT", value=1)

    def random_rntis(self):
        return [int(v) for v in self.rng.integers(1, 0x10000, 8)]

    # soft bits
    def noise(self):
        return [int(v) for v in quantize(noise_only(108, NOISE_ESN0, self.rng))]

    def dci(self, a, rnti, al, esn0=DCI_ESN0):
        k, e = a + 24, 108 * al
        bits = transmit_bits(random_payload(a, self.rng), rnti, k, e)
        soft = quantize(qpsk_channel(bits, esn0, self.rng))
        return [[int(v) for v in soft[108 * i:108 * (i + 1)]] for i in range(al)]

    def pbch(self, esn0=DCI_ESN0):
        """The eight packets of one PBCH occasion."""
        soft = quantize(qpsk_channel(pbch_transmit_bits(random_payload(PBCH_A, self.rng)), esn0, self.rng))
        return [[int(v) for v in soft[108 * i:108 * (i + 1)]] for i in range(8)]

    def et_sensitive_pbch(self, mstop):
        """Packets of a PBCH that the model detects with early termination off and ends early
        with it on."""
        code = build_code(PBCH_A + 24, 864)
        for esn0 in ET_SENSITIVE_ESN0:
            for _ in range(ET_SENSITIVE_TRIES):
                cces = self.pbch(esn0)
                ch = rate_recover(code, [v for cce in cces for v in cce])
                runs = [decode(DecodeJob(code.n_log, code.k, PBCH_A, code.info_mask, ch, (0,) * 8, 0, et, mstop,
                                         BUILD["fast"], False, True), record_events=False) for et in (False, True)]
                if runs[1].early and any(m.pbch for m in runs[0].matches):
                    return cces
        raise RuntimeError("no PBCH found that only one early-termination setting ends")

    def et_sensitive_dci(self, a, rntis, valid, tx, al, mstop):
        """CCEs of a DCI that the model detects with early termination off and ends early
        with it on, so the status record and descriptors tell which setting a decode ran with."""
        return self.split_dci(a, rntis, valid, tx, al, (False, mstop), (True, mstop), ET_SENSITIVE_ESN0)

    def split_dci(self, a, rntis, valid, tx, al, detects, ends, steps):
        """CCEs of a DCI that the model detects under one (ET_ENABLE, metric-stop table) and
        ends early under the other."""
        k, e = a + 24, 108 * al
        code = build_code(k, e)
        for esn0 in steps:
            for _ in range(ET_SENSITIVE_TRIES):
                cces = self.dci(a, rntis[tx], al, esn0)
                ch = rate_recover(code, [v for cce in cces for v in cce])
                runs = [decode(DecodeJob(code.n_log, k, a, code.info_mask, ch, tuple(rntis), valid, et, mstop,
                                         BUILD["fast"]), record_events=False) for et, mstop in (detects, ends)]
                if runs[1].early and any(m.rnti_idx == tx for m in runs[0].matches):
                    return cces
        raise RuntimeError(f"no DCI with A = {a}, AL{al} found that only one of the settings ends")

    def two_match_dci(self, a, rntis, tx, other, al):
        """CCEs of a DCI sent with RNTI index tx, and an RNTI for index other that a second
        list path of its decode matches. Returns the CCEs and rntis with index other replaced.
        Where the adaptive list is on, the second path is one of the first pass, whose two
        matches then end the job."""
        k, e = a + 24, 108 * al
        code = build_code(k, e)
        short = self.model.al_enable
        list_size = adaptive.FIRST_LIST if short else LIST_SIZE
        for _ in range(TWO_MATCH_TRIES * (LIST_SIZE - 1) // (list_size - 1)):
            cces = self.dci(a, rntis[tx], al)
            ch = rate_recover(code, [v for cce in cces for v in cce])
            plain = decode(DecodeJob(code.n_log, k, a, code.info_mask, ch, tuple(rntis), 1 << tx, False,
                                     MSTOP_TABLE_RESET, BUILD["fast"]), record_events=False, list_size=list_size)
            for slot in range(list_size):
                syndrome = plain.syndromes[slot] ^ ones_term(k)
                if not (plain.active >> slot) & 1 or syndrome >= 0x10000 or syndrome in rntis:
                    continue
                trial = list(rntis)
                trial[other] = syndrome
                if short:
                    runs = [job_passes(self, cces, a, al, trial, 0xFF, et=et).reported for et in (False, True)]
                else:
                    runs = [decode(DecodeJob(code.n_log, k, a, code.info_mask, ch, tuple(trial), 0xFF, et,
                                             MSTOP_TABLE_RESET, BUILD["fast"]), record_events=False).matches
                            for et in (False, True)]
                if all(sorted(m.rnti_idx for m in run) == sorted((tx, other)) for run in runs):
                    return cces, trial
        raise RuntimeError(f"no DCI with A = {a}, AL{al} found with a second matching path")

    def fill(self, addrs, dcis=(), pbchs=()):
        """Stream noise on every address, with the CCEs of each (first address, a, rnti, al) DCI
        and the eight packets of a PBCH from each address in pbchs."""
        data = {addr: self.noise() for addr in addrs}
        for first, a, rnti, al in dcis:
            for i, llrs in enumerate(self.dci(a, rnti, al)):
                data[first + i] = llrs
        for first in pbchs:
            for i, llrs in enumerate(self.pbch()):
                data[first + i] = llrs
        for addr in sorted(data, key=lambda _: self.rng.random()):
            self.cce(addr, data[addr])
        self.sync()

    # expected results
    def check(self, measure=False, walk_cut=False):
        """Expected results of every unfinished slot. walk_cut says that the strobe which cut a
        slot came while its table was still walked, so every job that the walk created before
        the cut is dropped, screened or not. Returns the model's slot results."""
        results = self.model.finish()
        walked = [r for r in results if r.mode != LOST]
        cut = any(r.mode == CUT or r.old_setting is not None for r in results)
        desc_total = -1 if cut else self.model.desc_ring.wr
        # A cut check also gives the model's own descriptor count, which assumes every
        # cut job dropped (or, where ET_ENABLE changed, every job on the old value), so
        # that later checks can be shifted by what was really written
        self.lines.append(f"CHECK {len(results)} {self.model.stat_ring.wr:x} "
                          f"{desc_total if desc_total < 0 else format(desc_total, 'x')} {int(measure)}"
                          + (f" {self.model.desc_ring.wr:x}" if cut else ""))
        irq = 0
        care = (1 << IRQ_SLOT_DONE) | (1 << IRQ_RING_OVERFLOW) | (1 << IRQ_STREAM_ERROR) | (1 << IRQ_OVERRUN)
        if walked:
            irq |= 1 << IRQ_SLOT_DONE
        for res in results:
            self.lines.append(f"SLOT {res.number} {res.count} {MODE_LETTER[res.mode]} {len(res.jobs)} "
                              f"{len(res.descs)}")
            if res.mode == LOST:
                irq |= 1 << IRQ_OVERRUN
                self.lines.append("ENDSLOT")
                continue
            if res.mode == CLOSED and res.count:
                irq |= 1 << IRQ_OVERRUN
            for job in res.jobs:
                screened = ""
                if job.result is not None and job.result.screened:
                    assert not job.descs
                    screened = f" S {job.carrier} {job.first_cce} {job.al} {job.a}"
                self.lines.append(f"JOB {job.index} {len(job.descs)}{screened}")
            if res.lost_descs:
                irq |= 1 << IRQ_RING_OVERFLOW
                self.lines.append(f"LOSTDESC {res.lost_descs}")
            if res.et_switch:
                self.lines.append(f"ETSWITCH {res.old_setting}")
            elif res.switch is not None:
                self.lines.append(f"SWITCH {res.switch}")
            for desc in res.descs:
                if not desc.written:
                    irq |= 1 << IRQ_RING_OVERFLOW
                written = 2 if desc.maybe_lost else int(desc.written)
                setting = "" if desc.setting is None else f" E{desc.setting}"
                self.lines.append(f"DESC {desc.job} {written} " + " ".join(hex128(b) for b in desc.beats) + setting)
            for rec in res.records:
                if not rec.written:
                    irq |= 1 << IRQ_RING_OVERFLOW
                if res.mode != CUT and (rec.alts[0][2] >> 24) & 3 == 3:
                    irq |= 1 << IRQ_OVERRUN
                ids = " ".join(str(j) for j in rec.jobs)
                alts = rec.alts
                if walk_cut and res.mode == CUT:
                    alts = [alt for alt in alts if alt[0] == "N" or alt[1] == (1 << len(rec.jobs)) - 1]
                self.lines.append(f"REC {rec.entry} {int(rec.written)} {len(rec.jobs)}{' ' + ids if ids else ''} "
                                  f"{len(alts)}")
                for kind, mask, word in alts:
                    self.lines.append(f"ALT {kind} {mask:x} {hex128(word)}")
            counters = res.counters if self.screen_counted else res.counters[:9]
            assert self.screen_counted or res.counters[9] in (0, -1), "jobs screened in a case that never set the enable"
            self.lines.append("CNT " + " ".join(str(v) for v in counters))
            if res.escalated_range is not None:
                self.lines.append("CNTRANGE 8 {} {}".format(*res.escalated_range))
            self.lines.append("ENDSLOT")
        errs = self.model.errors
        if self.model.stream_error:
            irq |= 1 << IRQ_STREAM_ERROR
        self.lines.append(f"IRQ {irq:x} {care:x}")
        self.lines.append(f"ERRS {errs['framing']} {errs['strobe']} {errs['desc_ovf']} {errs['stat_ovf']} "
                          f"{errs['slot_lost']}")
        self.lines.append("ENDCHECK")
        self.model.consume()
        # The testbench clears IRQ_PENDING at the end of every check
        self.model.stream_error = False
        return results

    def write(self, folder=CASES):
        self.lines.append("END")
        path = folder / f"top_{self.name}.txt"
        path.write_text("\n".join(self.lines) + "\n")
        return path


# ----------------------------------------------------------------------------
# Directed cases
# ----------------------------------------------------------------------------

def base_setup(case, carriers, et=True, desc_log=8, stat_log=9, margin=None, irq=0x3F, al=None, screen=False,
               screen_thresh=None):
    case.rings(desc_log, stat_log)
    for c, cfg in carriers.items():
        case.carrier(c, *cfg)
    case.start(et=et, irq=irq, margin=margin, al=al, screen=screen, screen_thresh=screen_thresh)


def four_carriers(case, sizes=(40, 60, 24, 100)):
    cfg = {}
    for c in range(NUM_CARRIERS):
        cfg[c] = (case.random_rntis(), 0xFF, list(sizes), 64 * c, 64)
    return cfg


def case_carriers():
    case = Case("carriers", 101)
    case.bus(aw=20, w=20, b=6, gap=20, apb=3)
    cfg = four_carriers(case)
    base_setup(case, cfg)
    entries, dcis, addrs = [], [], []
    for c in range(NUM_CARRIERS):
        rntis = cfg[c][0]
        entries.append(entry_word(8, AL_CODE[4], c, 0b0011, prio=c & 1))
        entries.append(entry_word(16, AL_CODE[2], c, 0b0100))
        dcis.append((64 * c + 8, 40 if c % 2 else 60, rntis[c + 1], 4))
        addrs += [64 * c + i for i in range(8, 18)]
    case.table(entries)
    case.fill(addrs, dcis)
    case.strobe()
    case.check()
    case.r("SLOT_COUNT", 1)
    return case


def case_al_levels():
    case = Case("al_levels", 102)
    case.bus(aw=30, w=30, b=10, gap=30, apb=5)
    sizes = [40, 60, 24, 100]
    rntis = case.random_rntis()
    base_setup(case, {0: (rntis, 0x0F, sizes, 0, 128)})
    entries, dcis = [], []
    layout = [(1, 0, 24), (2, 2, 40), (4, 4, 60), (8, 8, 40), (16, 16, 100)]
    for n, (al, first, a) in enumerate(layout):
        entries.append(entry_word(first, AL_CODE[al], 0, 1 << sizes.index(a), prio=n % 4))
        dcis.append((first, a, rntis[n % 4], al))
    entries.append(entry_word(32, AL_CODE[16], 0, 0b1111, prio=3))
    case.table(entries)
    case.fill(range(0, 48), dcis)
    case.strobe()
    case.check()
    return case


def case_rm_boundary():
    case = Case("rm_boundary", 103)
    case.bus(aw=10, w=10, b=4, gap=10, apb=2)
    sizes = [23, 24, 70, 71]
    rntis = case.random_rntis()
    base_setup(case, {1: (rntis, 0xFF, sizes, 32, 40)})
    entries = [entry_word(0, AL_CODE[1], 1, 0b0001), entry_word(1, AL_CODE[1], 1, 0b0010),
               entry_word(2, AL_CODE[2], 1, 0b0100), entry_word(4, AL_CODE[2], 1, 0b1000),
               entry_word(6, AL_CODE[1], 1, 0b0011), entry_word(8, AL_CODE[2], 1, 0b1100)]
    dcis = [(32 + 0, 23, rntis[0], 1), (32 + 1, 24, rntis[1], 1), (32 + 2, 70, rntis[2], 2),
            (32 + 4, 71, rntis[3], 2)]
    case.table(entries)
    case.fill(range(32, 42), dcis)
    case.strobe()
    case.check()
    return case


def case_same_set_prio():
    case = Case("same_set_prio", 104)
    case.bus(aw=25, w=25, b=8, gap=15, apb=4)
    sizes = [40, 60, 24, 100]
    rntis = case.random_rntis()
    base_setup(case, {2: (rntis, 0xFF, sizes, 100, 64)})
    entries = [entry_word(8, AL_CODE[4], 2, 0b0001, prio=3), entry_word(0, AL_CODE[8], 2, 0b0010, prio=1),
               entry_word(8, AL_CODE[4], 2, 0b0011, prio=0), entry_word(0, AL_CODE[8], 2, 0b0010, prio=2)]
    dcis = [(108, 40, rntis[4], 4)]
    case.table(entries)
    case.fill(range(100, 116), dcis)
    case.strobe()
    case.check()
    return case


def case_equal_sizes():
    case = Case("equal_sizes", 105)
    case.bus(aw=25, w=25, b=8, gap=15, apb=4)
    sizes = [40, 60, 40, 40]
    rntis = case.random_rntis()
    base_setup(case, {3: (rntis, 0xFF, sizes, 0, 32)})
    entries = [entry_word(0, AL_CODE[4], 3, 0b0101), entry_word(4, AL_CODE[4], 3, 0b1111),
               entry_word(0, AL_CODE[4], 3, 0b1000)]
    dcis = [(0, 40, rntis[6], 4), (4, 60, rntis[1], 4)]
    case.table(entries)
    case.fill(range(0, 8), dcis)
    case.strobe()
    case.check()
    return case


def case_overlap():
    case = Case("overlap", 106)
    case.bus(aw=20, w=20, b=6, gap=20, apb=3)
    sizes = [40, 60, 24, 100]
    rntis = case.random_rntis()
    base_setup(case, {0: (rntis, 0xFF, sizes, 0, 64)})
    entries = [entry_word(0, AL_CODE[8], 0, 0b0001, prio=0), entry_word(4, AL_CODE[2], 0, 0b0001, prio=1),
               entry_word(0, AL_CODE[16], 0, 0b0001, prio=0), entry_word(4, AL_CODE[4], 0, 0b0001),
               entry_word(5, AL_CODE[1], 0, 0b0001)]
    dcis = [(4, 40, rntis[3], 2)]
    case.table(entries)
    case.fill(range(0, 16), dcis)
    case.strobe()
    case.check()
    return case


def case_all_rntis():
    case = Case("all_rntis", 107)
    case.bus(aw=20, w=20, b=6, gap=20, apb=3)
    sizes = [40, 60, 24, 100]
    rntis = case.random_rntis()
    rntis[5] = rntis[2]
    other = (rntis[0] ^ 0x5A5A) or 1
    base_setup(case, {1: (rntis, 0xFF, sizes, 64, 64)})
    entries = [entry_word(4 * i, AL_CODE[4], 1, 0b0001) for i in range(6)]
    dcis = [(64 + 0, 40, rntis[2], 4), (64 + 4, 40, rntis[5], 4), (64 + 8, 40, rntis[7], 4),
            (64 + 12, 40, rntis[0], 4), (64 + 16, 40, other, 4)]
    case.table(entries)
    case.fill(range(64, 88), dcis)
    case.strobe()
    case.check()
    return case


def case_invalid():
    case = Case("invalid", 108)
    case.bus(aw=20, w=20, b=6, gap=20, apb=3)
    rntis = case.random_rntis()
    base_setup(case, {0: (rntis, 0xFF, [40, 10, 141, 85], 0, 32),
                      1: (rntis, 0xFF, [40, 60, 24, 100], 240, 32)})
    entries = [
        entry_word(0, 5, 0, 0b0001),              # bad_al
        entry_word(0, 7, 0, 0b0000),              # bad_al and empty_mask
        entry_word(0, AL_CODE[4], 0, 0b0000),     # empty_mask
        entry_word(0, AL_CODE[4], 0, 0b0010),     # size_range (10)
        entry_word(0, AL_CODE[4], 0, 0b0100),     # size_range (141)
        entry_word(0, AL_CODE[1], 0, 0b1000),     # k_above_e (85 + 24 > 108)
        entry_word(0, AL_CODE[1], 0, 0b1001),     # k_above_e on one size
        entry_word(30, AL_CODE[4], 0, 0b0001),    # cce_range (30 + 4 > 32)
        entry_word(12, AL_CODE[8], 1, 0b0001),    # cce_range (240 + 12 + 8 > 256)
        entry_word(28, AL_CODE[16], 0, 0b0110),   # cce_range and size_range
        entry_word(8, AL_CODE[4], 0, 0b0001),     # missing CCE
        entry_word(0, AL_CODE[4], 0, 0b0001),     # valid
        entry_word(0, AL_CODE[2], 1, 0b0001),     # valid, carrier 1
        entry_word(4, AL_CODE[2], 1, 0b0001),     # missing CCE on carrier 1
    ]
    case.table(entries)
    addrs = [a for a in range(0, 16) if a != 10] + [240, 241, 242]
    case.fill(addrs, [(0, 40, rntis[2], 4)])
    case.strobe()
    case.check()
    return case


def slot_table(count):
    """count AL4 entries spread over the carriers, one size each, distinct CCE sets."""
    entries = []
    for n in range(count):
        c = n % NUM_CARRIERS
        first = 4 * ((n // NUM_CARRIERS) % 16)
        entries.append(entry_word(first, AL_CODE[4], c, 1 << (n % 4), prio=n % 3))
    return entries


def dcis_for(entries, cfg, sizes, every=3, al=4):
    dcis = []
    for n, word in enumerate(entries):
        if n % every:
            continue
        first, c, mask = word & 0xFF, (word >> 12) & 3, (word >> 16) & 0xF
        p = mask.bit_length() - 1
        dcis.append((cfg[c][3] + first, sizes[p], cfg[c][0][n % 8], al))
    return dcis


def used_addrs(entries, cfg):
    addrs = set()
    for word in entries:
        first, al, c = word & 0xFF, (word >> 8) & 7, (word >> 12) & 3
        addrs.update(cfg[c][3] + first + i for i in range(1 << al))
    return sorted(addrs)


def case_strobe_pending():
    case = Case("strobe_pending", 109)
    case.bus(aw=10, w=10, b=4, gap=10, apb=3)
    sizes = [40, 60, 24, 100]
    cfg = four_carriers(case, sizes)
    base_setup(case, cfg)
    entries = slot_table(16)
    case.table(entries)
    case.fill(used_addrs(entries, cfg), dcis_for(entries, cfg, sizes))
    case.awhold(True)
    case.strobe()
    case.idle(3000)
    case.fill(used_addrs(entries, cfg), dcis_for(entries, cfg, sizes, every=2))
    case.strobe("cut")
    case.idle(200)
    case.awhold(False)
    case.check()
    case.r("SLOT_COUNT", 2)
    return case


def case_close_strobes():
    case = Case("close_strobes", 110)
    case.bus(aw=10, w=10, b=4, gap=0, apb=2)
    sizes = [40, 60, 24, 100]
    cfg = four_carriers(case, sizes)
    base_setup(case, cfg)
    entries = slot_table(12)
    case.table(entries)
    case.fill(used_addrs(entries, cfg), dcis_for(entries, cfg, sizes))
    case.strobe()
    case.idle(150)
    case.strobe("cut", length=2)
    case.fill(used_addrs(entries, cfg), dcis_for(entries, cfg, sizes, every=2))
    case.idle(8000)
    case.check()
    case.fill(used_addrs(entries, cfg), dcis_for(entries, cfg, sizes, every=4))
    case.strobe()
    case.check()
    case.r("ERR_STROBE", 1)
    return case


def case_stall_queue():
    case = Case("stall_queue", 111)
    case.bus(aw=10, w=10, b=4, gap=10, apb=3)
    sizes = [40, 60, 24, 100]
    cfg = four_carriers(case, sizes)
    base_setup(case, cfg, stat_log=10)
    entries = slot_table(64)
    for n in range(8, 64, 2):
        entries[n] = entry_word(0, 6, n % 4, 1)
    case.table(entries)
    case.fill(used_addrs(entries, cfg), dcis_for(entries, cfg, sizes, every=4))
    case.awhold(True)
    case.strobe()
    case.idle(2000)
    case.table(entries[:3])
    for n in range(6):
        case.fill(used_addrs(entries[:3], cfg)[:2])
        case.strobe("stalled")
        case.idle(300)
    case.r("ERR_SLOT_LOST", 2)
    case.awhold(False)
    case.check()
    case.table(entries[:5])
    case.fill(used_addrs(entries[:5], cfg), dcis_for(entries[:5], cfg, sizes, every=2))
    case.strobe()
    case.check()
    return case


def case_straddle():
    case = Case("straddle", 112)
    case.bus(aw=10, w=10, b=4, gap=0, apb=3)
    sizes = [40, 60, 24, 100]
    rntis = case.random_rntis()
    base_setup(case, {0: (rntis, 0xFF, sizes, 0, 64)})
    entries = [entry_word(0, AL_CODE[4], 0, 0b0001), entry_word(4, AL_CODE[2], 0, 0b0001),
               entry_word(6, AL_CODE[1], 0, 0b0001), entry_word(8, AL_CODE[1], 0, 0b0001)]
    case.table(entries)
    dci = case.dci(40, rntis[1], 1)[0]
    case.fill(range(0, 6), [(0, 40, rntis[0], 4)])
    case.straddle(6, dci, 3)
    case.check()
    case.r("ERR_FRAMING", 1)
    case.fill(range(0, 6), [(4, 40, rntis[2], 2)])
    case.cce(8, case.noise())
    case.sync()
    case.last_beat_strobe(6, dci)
    case.check()
    case.r("ERR_FRAMING", 1)
    return case


def case_commit_strobe():
    case = Case("commit_strobe", 113)
    case.bus(aw=15, w=15, b=5, gap=10, apb=0)
    sizes = [40, 60, 24, 100]
    cfg = four_carriers(case, sizes)
    base_setup(case, cfg)
    addrs = used_addrs(slot_table(16), cfg)
    table_a = slot_table(6)
    case.table(table_a)
    case.fill(addrs, dcis_for(table_a, cfg, sizes, every=2))
    changed = entry_word(12, AL_CODE[4], 0, 0b0010, prio=1)
    case.strobe_write("ENTRY", 0, 0, changed)
    case.check()
    case.r("ENTRY", changed, 0)
    case.r("COMMIT", 0)
    case.fill(addrs, dcis_for(table_a, cfg, sizes, every=3))
    case.strobe_write("COMMIT", 0, 0, 1)
    case.check()
    case.r("COMMIT", 1)
    case.fill(addrs, dcis_for([changed] + table_a[1:], cfg, sizes, every=2))
    case.w("ENTRY", 1, value=entry_word(8, AL_CODE[8], 1, 0b0100))
    case.strobe_write("COMMIT", 0, 0, 1)
    case.check()
    case.r("COMMIT", 1)
    case.w("ENTRY", 2, value=entry_word(0, AL_CODE[16], 2, 0b1000, prio=2))
    case.fill(addrs)
    case.strobe()
    case.check()
    for slot in range(3):
        rotated = slot_table(8 + slot)[slot:]
        case.table(rotated)
        case.fill(addrs, dcis_for(rotated, cfg, sizes, every=2 + slot))
        case.strobe()
        case.check()
    return case


def case_empty_table():
    case = Case("empty_table", 114)
    case.bus(aw=20, w=20, b=6, gap=10, apb=3)
    sizes = [40, 60, 24, 100]
    cfg = four_carriers(case, sizes)
    base_setup(case, cfg)
    case.table([])
    case.fill(range(0, 8))
    case.strobe()
    case.check()
    table = slot_table(4)
    case.table(table)
    case.fill(used_addrs(table, cfg), dcis_for(table, cfg, sizes, every=2))
    case.strobe()
    case.check()
    case.table([])
    case.strobe()
    case.check()
    case.r("CNT_SLOT", 3)
    return case


def case_full_ring():
    case = Case("full_ring", 115)
    case.bus(aw=20, w=20, b=6, gap=10, apb=3)
    sizes = [40, 60, 24, 100]
    cfg = four_carriers(case, sizes)
    base_setup(case, cfg, stat_log=2)
    table = slot_table(9)
    case.table(table)
    case.fill(used_addrs(table, cfg), dcis_for(table, cfg, sizes, every=3))
    case.strobe()
    case.check()
    case.r("ERR_STAT_OVF", 5)
    case.fill(used_addrs(table, cfg), dcis_for(table, cfg, sizes, every=2))
    case.strobe()
    case.check()
    return case


def case_bus_error():
    case = Case("bus_error", 116)
    case.bus(aw=20, w=20, b=10, gap=10, apb=3)
    sizes = [40, 60, 24, 100]
    cfg = four_carriers(case, sizes)
    base_setup(case, cfg)
    table = slot_table(8)
    case.table(table)
    case.fill(used_addrs(table, cfg), dcis_for(table, cfg, sizes, every=2))
    case.slverr(3)
    case.strobe()
    case.check()
    case.r("BUS_ERR_STATUS", 0)
    case.slverr(1)
    case.fill(used_addrs(table, cfg), dcis_for(table, cfg, sizes, every=3))
    case.strobe()
    case.check()
    return case


def case_reset():
    case = Case("reset", 117)
    case.bus(aw=30, w=30, b=8, gap=10, apb=3)
    sizes = [40, 60, 24, 100]
    cfg = four_carriers(case, sizes)
    base_setup(case, cfg)
    table = slot_table(12)
    case.table(table)
    case.fill(used_addrs(table, cfg), dcis_for(table, cfg, sizes, every=2))
    case.strobe()

    # reset while slot 1 decodes, once its first descriptor burst is part-way out
    for addr in used_addrs(table, cfg)[:6]:
        case.cce(addr, case.noise())
    first = cfg[0][3]
    dci = case.dci(40, cfg[0][0][0], 4)
    case.reset(first, dci[0], when="BURST")
    for reg, value in (("ID", ID_VALUE), ("BUILD", build_value()), ("CTRL", case.model.ctrl_value()), ("SLOT_COUNT", 0),
                       ("DESC_WR_IDX", 0), ("STAT_WR_IDX", 0), ("TABLE_COUNT", 0), ("ERR_STROBE", 0),
                       ("ERR_FRAMING", 0), ("IRQ_PENDING", 0), ("STATUS", STATUS_CFG_IDLE), ("MARGIN_THRESH", 0),
                       ("CNT_SLOT", 0), ("CNT_ESCALATED", 0), ("CNT_SCREENED", 0)):
        case.r(reg, value)
    case.r("MSTOP_BOUNDS", sum(b << (8 * n) for n, b in enumerate(MSTOP_BOUNDS_RESET)))
    for t, reset in enumerate(MSTOP_TABLES_RESET):
        for i in range(MSTOP_REGS):
            case.r("MSTOP_TABLE", mstop_pair(reset, i), t, i)
        case.r("GATE_THRESH", case.model.static_value("GATE_THRESH", t), t)
        case.r("SCREEN_THRESH", SCREEN_THRESH_RESET[t], t)
    # Release 1.1's table offsets and the holes of the table windows are unmapped
    for offset in UNMAPPED_OFFSETS:
        case.r("RAW", 0, i=offset, err=1)
    case.w("ID", value=0, err=1)
    base_setup(case, cfg)
    table = [entry_word(0, AL_CODE[4], 0, 0b0001)] + table[1:6]
    case.table(table)
    for i in range(1, 4):
        case.cce(first + i, dci[i])
    case.fill([a for a in used_addrs(table, cfg) if a not in range(first, first + 4)])
    case.strobe()
    case.check()
    case.r("SLOT_COUNT", 1)

    # reset while slot 2 decodes, in the middle of a stream packet and of an APB write
    table = slot_table(8)
    case.table(table)
    case.fill(used_addrs(table, cfg), dcis_for(table, cfg, sizes, every=3))
    case.strobe()
    case.idle(600)
    for addr in used_addrs(table, cfg)[:4]:
        case.cce(addr, case.noise())
    second = cfg[1][3]
    dci = case.dci(60, cfg[1][0][1], 2)
    case.reset(second, dci[0], when="PACKET", tail=True, hold=("MARGIN_THRESH", 3))
    case.sync()
    for reg, value in (("MARGIN_THRESH", 3), ("ERR_FRAMING", 1), ("IRQ_PENDING", 1 << IRQ_STREAM_ERROR),
                       ("SLOT_COUNT", 0), ("ERR_STROBE", 0), ("STAT_WR_IDX", 0)):
        case.r(reg, value)
    base_setup(case, cfg)
    table = [entry_word(0, AL_CODE[2], 1, 0b0010)] + slot_table(6)[1:]
    case.table(table)
    case.cce(second + 1, dci[1])
    case.fill([a for a in used_addrs(table, cfg) if a not in (second, second + 1)])
    case.strobe()
    case.check()
    case.r("SLOT_COUNT", 1)
    return case


def readable(case, name, i=0, j=0):
    """Read value that the model gives, BUILD from the build the case is written for."""
    return build_value() if name == "BUILD" else case.model.read(name, i, j)


def mapped_registers():
    """(name, i, j) of every mapped register, in offset order."""
    found = [register_at(offset) for offset in range(0, APB_ADDR_MASK + 1, 4)]
    return [reg for reg in found if reg is not None]


def read_all(case):
    for name, i, j in mapped_registers():
        case.r(name, readable(case, name, i, j), i, j)


def case_regs():
    """The register block as software sees it: every mapped register and every hole of the map,
    read-only and write-one-to-clear or set registers, reserved bits, byte lanes and the clamps
    after the lane merge. Then a slot whose bank went in partly through byte lanes, and a bus
    error whose sticky bit clears only through its own lane."""
    case = Case("regs", 170)
    case.bus(apb=3)
    model = case.model

    # reset values, and address bits 1:0 ignored
    read_all(case)
    case.r("RAW", ID_VALUE, i=0x003)

    # every hole: reads 0, and reads and writes end with PSLVERR
    holes = [offset for offset in range(0, APB_ADDR_MASK + 1, 4) if register_at(offset) is None]
    for offset in holes:
        case.r("RAW", 0, i=offset, err=1)
        case.w("RAW", offset, value=0xFFFFFFFF)

    # every read-only register refuses a write, and nothing of the above changed any register
    for name, i, j in mapped_registers():
        if register_access(name) == "RO":
            case.w(name, i, j, 0xFFFFFFFF)
    read_all(case)

    # reserved bits read 0, and TABLE_COUNT and CCE_COUNT clamp
    ones = ["CTRL", "TABLE_COUNT", "MARGIN_THRESH", "IRQ_ENABLE", "DESC_BASE_LO", "DESC_BASE_HI", "DESC_SIZE_LOG",
            "DESC_RD_IDX", "STAT_BASE_LO", "STAT_BASE_HI", "STAT_SIZE_LOG", "STAT_RD_IDX", "MSTOP_BOUNDS"]
    indexed = [("ENTRY", 0, 0), ("ENTRY", 63, 0), ("CAR_RNTI", 3, 7), ("CAR_RNTI_VALID", 2, 0), ("CAR_SIZES", 1, 0),
               ("CAR_CCE_BASE", 0, 0), ("CAR_CCE_COUNT", 3, 0), ("MSTOP_TABLE", 19, 7), ("GATE_THRESH", 5, 0),
               ("SCREEN_THRESH", 12, 0)]
    for name, i, j in [(name, 0, 0) for name in ones] + indexed:
        # ENABLE stays clear, so that the static registers can still be written
        case.w(name, i, j, 0xFFFFFFFE if name == "CTRL" else 0xFFFFFFFF)
        case.r(name, readable(case, name, i, j), i, j)

    # byte lanes of plain registers, of the bank and of the configuration
    for name, i, j, value, lanes in (
            ("ENTRY", 5, 0, 0x11223344, 0xF), ("ENTRY", 5, 0, 0xFFFFFFFF, 0b0100), ("ENTRY", 5, 0, 0, 0b0000),
            ("ENTRY", 5, 0, 0xEEEE00EE, 0b1001), ("CAR_SIZES", 2, 0, 0x8C6A4F18, 0b1010),
            ("CAR_RNTI", 1, 4, 0xA5A5C3C3, 0b0010), ("MARGIN_THRESH", 0, 0, 0x00000ABC, 0b0010),
            ("MARGIN_THRESH", 0, 0, 0x00000ABC, 0b0001), ("CTRL", 0, 0, 0, 0b1110),
            ("TABLE_COUNT", 0, 0, 0x41, 0b0001), ("TABLE_COUNT", 0, 0, 0xFFFFFF00, 0b1110),
            ("TABLE_COUNT", 0, 0, 0x05, 0b0001), ("CAR_CCE_COUNT", 1, 0, 0x100, 0xF),
            ("CAR_CCE_COUNT", 1, 0, 0xFF, 0b0001), ("CAR_CCE_COUNT", 1, 0, 0, 0b0010),
            ("CAR_CCE_COUNT", 1, 0, 0x1C0, 0b0010), ("CAR_CCE_COUNT", 1, 0, 0x1C0, 0b0001),
            ("SCREEN_THRESH", 7, 0, 0xFFFF0234, 0b0010), ("MSTOP_BOUNDS", 0, 0, 0x00605040, 0b0100)):
        case.w(name, i, j, value, strobe=lanes)
        case.r(name, readable(case, name, i, j), i, j)

    # COMMIT sets only through lane 0 and by a 1
    for value, lanes in ((1, 0b1110), (0, 0xF), (0xFFFFFFFE, 0xF), (1, 0b0001)):
        case.w("COMMIT", value=value, strobe=lanes)
        case.r("COMMIT", readable(case, "COMMIT"))

    # STREAM_ERROR of a bad packet clears only by a 1 through lane 0
    case.bad_cce(0x10, case.noise(), "SHORT", 1)
    case.sync()
    case.idle(8)
    case.r("ERR_FRAMING", readable(case, "ERR_FRAMING"))
    for value, lanes in ((1 << IRQ_STREAM_ERROR, 0b1110), (0x2F, 0xF), (1 << IRQ_STREAM_ERROR, 0b0001)):
        case.r("IRQ_PENDING", readable(case, "IRQ_PENDING"))
        case.w("IRQ_PENDING", value=value, strobe=lanes)
    case.r("IRQ_PENDING", readable(case, "IRQ_PENDING"))
    read_all(case)

    # a slot whose carrier and entries went in partly through byte lanes
    sizes = [40, 60, 24, 100]
    rntis = case.random_rntis()
    case.rings()
    case.w("DESC_RD_IDX", value=0)
    case.w("STAT_RD_IDX", value=0)
    case.w("IRQ_ENABLE", value=0x3F)
    case.w("MARGIN_THRESH", value=0)
    case.w("MSTOP_BOUNDS", value=sum(b << (8 * n) for n, b in enumerate(MSTOP_BOUNDS_RESET)))
    case.w("SCREEN_THRESH", 7, value=SCREEN_THRESH_RESET[7])
    for j, value in enumerate(rntis):
        case.w("CAR_RNTI", 0, j, value & 0xFF, strobe=0b0001)
        case.w("CAR_RNTI", 0, j, value | 0xFFFF0000, strobe=0b1110)
    case.w("CAR_RNTI_VALID", 0, value=0xFF)
    for p, a in enumerate(sizes):
        case.w("CAR_SIZES", 0, value=a << (8 * p), strobe=1 << p)
    case.w("CAR_CCE_BASE", 0, value=0)
    case.w("CAR_CCE_COUNT", 0, value=0x20, strobe=0b0001)
    case.w("CAR_CCE_COUNT", 0, value=0, strobe=0b0010)
    entries = [entry_word(4 * n, AL_CODE[4], 0, 1 << (n % 4), prio=n % 3) for n in range(6)]
    for i, word in enumerate(entries):
        case.w("ENTRY", i, value=word & 0x0000FFFF, strobe=0b0011)
        case.w("ENTRY", i, value=word & 0xFFFF0000, strobe=0b1100)
    case.w("TABLE_COUNT", value=len(entries))
    for i in range(len(entries), 64):
        case.w("ENTRY", i, value=0, strobe=0xF)
    case.w("COMMIT", value=1, strobe=0b0001)
    case.w("CTRL", value=case.ctrl_word(enable=True, et=True, al=True))
    case.fill(range(0, 24), [(0, 40, rntis[0], 4), (8, 24, rntis[2], 4), (16, 40, rntis[4], 4)])
    case.strobe()
    case.check()

    # the sticky bus error clears only by a 1 through lane 0
    case.slverr(1)
    case.fill(range(0, 24), [(4, 60, rntis[1], 4)])
    case.strobe()
    case.idle(20000)
    for value, lanes in ((1, 0b1110), (0, 0xF)):
        case.w("BUS_ERR_STATUS", value=value, strobe=lanes)
        case.r("BUS_ERR_STATUS", 1)
    case.check()
    return case


UNMAPPED_OFFSETS = (0x44, 0x0C4, 0x0E0, 0x0FC, 0x300, 0x30C, 0x3A0, 0x3FC, 0x428, 0x43C, 0x8E8, 0x8FC, 0x900,
                    0xFFC)


def case_throughput():
    case = Case("throughput", 118)
    case.bus()
    sizes = [40, 60, 80, 100]
    cfg = four_carriers(case, sizes)
    base_setup(case, cfg, et=False)
    entries = []
    for n in range(64):
        c = n % NUM_CARRIERS
        entries.append(entry_word(4 * (n // NUM_CARRIERS), AL_CODE[4], c, 1 << ((n // 4) % 4)))
    case.table(entries)
    case.fill(range(256), dcis_for(entries, cfg, sizes, every=1))
    case.strobe()
    case.check(measure=True)
    return case


def case_lost_desc():
    case = Case("lost_desc", 119)
    case.bus(aw=20, w=20, b=6, gap=10, apb=3)
    sizes = [40, 60, 24, 100]
    cfg = four_carriers(case, sizes)
    base_setup(case, cfg, desc_log=2)

    # twelve detected jobs meet a ring of four, one entry has a second size and one merges
    table = slot_table(12)
    dcis = dcis_for(table, cfg, sizes, every=1)
    table[1] |= 0b0001 << 16
    table.append(table[0] & ~(3 << 24) | (3 << 24))
    case.table(table)
    case.fill(used_addrs(table, cfg), dcis)
    case.strobe()
    case.check()
    case.r("ERR_DESC_OVF", 8)

    # exactly a ring's worth, so nothing is lost
    table = slot_table(8)
    case.table(table)
    case.fill(used_addrs(table, cfg), dcis_for(table, cfg, sizes, every=2))
    case.strobe()
    case.check()
    case.r("ERR_DESC_OVF", 8)
    return case


def case_framing():
    case = Case("framing", 121)
    case.bus(aw=10, w=10, b=4, gap=0, apb=3)
    sizes = [40, 60, 24, 100]
    rntis = case.random_rntis()
    base_setup(case, {0: (rntis, 0xFF, sizes, 0, 64)})
    al1 = [4, 5, 6, 7, 8, 9, 10, 12, 13, 14, 16, 17, 18, 20]
    entries = [entry_word(0, AL_CODE[4], 0, 0b0001)] + [entry_word(a, AL_CODE[1], 0, 0b0001) for a in al1]
    entries.append(entry_word(4, AL_CODE[2], 0, 0b0001))
    case.table(entries)

    good = {a: case.dci(40, rntis[a % 8], 1)[0] for a in al1}
    for i, llrs in enumerate(case.dci(40, rntis[0], 4)):
        case.cce(i, llrs)
    # a good copy first where a later bad packet must leave it alone, or must clear it
    for addr in (9, 13, 17, 20):
        case.cce(addr, good[addr])
    # TLAST on beat 2, and a one-beat packet, each followed at once by a good packet
    case.bad_cce(4, case.noise(), "SHORT", 2)
    case.cce(5, good[5])
    case.bad_cce(6, case.noise(), "SHORT", 0)
    case.cce(7, good[7])
    # no TLAST on beat 6: the whole next packet is dropped
    case.bad_cce(8, case.noise(), "NOLAST")
    case.dropped_cce(9, case.noise())
    case.cce(10, good[10])
    # TUSER changes on beat 3 and on the TLAST beat, to addresses that hold good packets
    case.bad_cce(12, case.noise(), "TUSER", 3, 13)
    case.cce(14, good[14])
    case.bad_cce(16, case.noise(), "TUSER", 6, 17)
    case.cce(18, good[18])
    # a bad packet for an address that was good clears it
    case.bad_cce(20, good[20], "SHORT", 5)
    case.sync()
    case.r("ERR_FRAMING", 6)
    case.strobe()
    case.check()

    # the next slot sees the same addresses well framed, with stream gaps
    case.bus(aw=10, w=10, b=4, gap=30, apb=3)
    case.fill(range(0, 24), [(0, 40, rntis[1], 4)] + [(a, 40, rntis[(a + 3) % 8], 1) for a in al1])
    case.strobe()
    case.check()
    case.r("ERR_FRAMING", 6)
    return case


def case_et_switch():
    case = Case("et_switch", 120)
    case.bus(aw=10, w=10, b=4, gap=10, apb=2)
    sizes = [40, 60, 24, 100]
    cfg = four_carriers(case, sizes)
    case.rings()
    for c, setting in cfg.items():
        case.carrier(c, *setting)
    case.start(et=False, mstop=ET_SWITCH_MSTOP)
    table = slot_table(16)

    def slot_data():
        data = {addr: case.noise() for addr in used_addrs(table, cfg)}
        for n, word in enumerate(table):
            if n % 4 == 3:
                continue
            first, c, mask = word & 0xFF, (word >> 12) & 3, (word >> 16) & 0xF
            cces = case.et_sensitive_dci(sizes[mask.bit_length() - 1], cfg[c][0], cfg[c][1], n % 8, 4,
                                         ET_SWITCH_MSTOP)
            for i, llrs in enumerate(cces):
                data[cfg[c][3] + first + i] = llrs
        case.deliver(data)

    # early termination turned on and off while slots decode
    switch_slots(case, table, slot_data, "CTRL", 0, (case.ctrl_word(et=False), case.ctrl_word(et=True)),
                 SWITCH_EARLY_DECODE, ET_SWITCH_MID)
    return case


def case_lost_part():
    case = Case("lost_part", 122)
    case.bus(aw=20, w=20, b=6, gap=10, apb=3)
    sizes = [40, 60, 24, 100]
    cfg = four_carriers(case, sizes)

    # DCIs that a second list path also matches under another configured RNTI
    two = {}
    for c, a in ((0, 40), (1, 60), (2, 24)):
        cces, rntis = case.two_match_dci(a, cfg[c][0], 2, 5, 4)
        cfg[c] = (rntis,) + cfg[c][1:]
        two[c] = cces
    base_setup(case, cfg, desc_log=0)

    def slot_data(table, dcis):
        data = {addr: case.noise() for addr in used_addrs(table, cfg)}
        data.update(dcis)
        case.deliver(data)

    def placed(c, first, cces):
        return {cfg[c][3] + first + i: llrs for i, llrs in enumerate(cces)}

    # one job with two matches at a ring of one record: the RNTI 5 descriptor is lost, and
    # both entries that name the job get lost_desc
    table = [entry_word(0, AL_CODE[4], 0, 0b0001, prio=1), entry_word(8, AL_CODE[4], 1, 0b0010),
             entry_word(0, AL_CODE[4], 0, 0b0011, prio=0), entry_word(16, AL_CODE[8], 2, 0b0100)]
    case.table(table)
    slot_data(table, placed(0, 0, two[0]))
    case.strobe()
    case.check()
    case.r("ERR_DESC_OVF", 1)

    # three detected jobs with five descriptors at a ring of four: one is lost, from either
    # two-match job or the one-match job, depending on the order the engines finish in
    case.w("CTRL", value=case.ctrl_word(enable=False))
    case.w("DESC_SIZE_LOG", value=2)
    case.w("CTRL", value=case.ctrl_word(enable=True))
    table = [entry_word(0, AL_CODE[4], 1, 0b0010), entry_word(8, AL_CODE[4], 2, 0b0100, prio=2),
             entry_word(4, AL_CODE[4], 3, 0b0001), entry_word(8, AL_CODE[4], 2, 0b0101, prio=1)]
    case.table(table)
    one = case.dci(40, cfg[3][0][6], 4)
    slot_data(table, {**placed(1, 0, two[1]), **placed(2, 8, two[2]), **placed(3, 4, one)})
    case.strobe()
    case.check()
    case.r("ERR_DESC_OVF", 2)

    # the two two-match jobs alone fill the ring exactly, so nothing is lost
    table = table[:2]
    case.table(table)
    slot_data(table, {**placed(1, 0, two[1]), **placed(2, 8, two[2])})
    case.strobe()
    case.check()
    case.r("ERR_DESC_OVF", 2)
    return case


def switch_slots(case, table, slot_data, reg, i, values, early, mid, j=0, classes=True):
    """Four slots that meet a write of values[1], values[0], values[1] and values[0]. The
    first and the last write come early enough that the whole slot must see them, the others
    in mid-slot. A last slot runs with values[0] alone. Without classes the writes change
    nothing in the build, and every slot must show that."""
    if classes:
        case.live_classes("new", "old", "either")
    case.table(table)
    for value, offset in ((values[1], early), (values[0], mid[0]), (values[1], mid[1]), (values[0], early)):
        slot_data()
        case.strobe()
        case.timed_write(reg, i, value, offset, j)
        case.check()
    slot_data()
    case.strobe()
    case.check()


def armed_mstop_table():
    """The table of the switch cases: every entry off but the pair of the switched register."""
    armed = list(MSTOP_TABLE_OFF)
    armed[2 * MSTOP_SWITCH_REG] = armed[2 * MSTOP_SWITCH_REG + 1] = MSTOP_SWITCH_ENTRY
    return armed


def static_slots(case, table, slot_data, writes):
    """One slot for each list of (register, i, j, value, offset) writes, made at T + offset while
    the slot decodes. Each must fail and change nothing, and the registers read back as before."""
    case.table(table)
    for slot_writes in writes:
        slot_data()
        case.strobe()
        for reg, i, j, value, offset in slot_writes:
            case.timed_write(reg, i, value, offset, j)
        case.check()
    for reg, i, j in sorted({w[:3] for slot_writes in writes for w in slot_writes}):
        case.r(reg, case.model.static_value(reg, i, j), i, j)


# Release 1.1 read the metric-stop tables live, so these two cases wrote a table register while
# a slot decoded and accepted either value between the limits of the live-register rule. Since a
# table takes eight writes and a decode copies it whole, a copy could fall between two of them,
# and a boundary write could put a job in a class whose table was fitted at a larger K. The tables
# and boundaries are therefore static now (design review, A4), and the same mid-slot writes must
# end with PSLVERR and leave every decode on the tables written before the block was enabled.

def case_mstop_switch():
    case = Case("mstop_switch", 123)
    case.bus(aw=10, w=10, b=4, gap=10, apb=2)
    sizes = [40, 60, 24, 100]
    cfg = four_carriers(case, sizes)
    case.rings()
    for c, setting in cfg.items():
        case.carrier(c, *setting)

    # At the reset boundaries every K is class 0: those tables are armed and the others off, so
    # a boundary write that got through would show as well as a table write
    armed = armed_mstop_table()
    tables = [armed if t % 4 == 0 else MSTOP_TABLE_OFF for t in range(MSTOP_TABLE_COUNT)]
    case.start(et=True, mstop=tables)
    table = slot_table(16)
    own = mstop_table_index(4, 24 + sizes[0], MSTOP_BOUNDS_RESET)

    # three of four entries carry a DCI that only the armed stop ends, the fourth a DCI
    # that both tables detect
    def slot_data():
        data = {addr: case.noise() for addr in used_addrs(table, cfg)}
        for n, word in enumerate(table):
            first, c, mask = word & 0xFF, (word >> 12) & 3, (word >> 16) & 0xF
            a = sizes[mask.bit_length() - 1]
            if n % 4 == 3:
                cces = case.dci(a, cfg[c][0][n % 8], 4)
            else:
                cces = case.split_dci(a, cfg[c][0], cfg[c][1], n % 8, 4, (True, MSTOP_TABLE_OFF),
                                      (True, tuple(armed)), MSTOP_SENSITIVE_ESN0)
            for i, llrs in enumerate(cces):
                data[cfg[c][3] + first + i] = llrs
        case.deliver(data)

    off = ("MSTOP_TABLE", own, MSTOP_SWITCH_REG, MSTOP_SWITCH_OFF)
    static_slots(case, table, slot_data, [[off + (SWITCH_EARLY_DECODE,)], [off + (MSTOP_SWITCH_MID[0],)],
                                          [("MSTOP_BOUNDS", 0, 0, 0, MSTOP_SWITCH_MID[1])],
                                          [off + (SWITCH_EARLY_DECODE,)], []])
    return case


def case_mstop_level_switch():
    case = Case("mstop_level_switch", 125)
    case.bus(aw=10, w=10, b=4, gap=10, apb=2)
    sizes = [40, 60, 24, 100]
    cfg = four_carriers(case, sizes)
    case.rings()
    for c, setting in cfg.items():
        case.carrier(c, *setting)
    armed = armed_mstop_table()
    own = mstop_table_index(4, 24 + sizes[0], MSTOP_BOUNDS_RESET)
    other = mstop_table_index(8, 24 + sizes[0], MSTOP_BOUNDS_RESET)
    tables = [MSTOP_TABLE_OFF] * MSTOP_TABLE_COUNT
    tables[own] = armed
    case.start(et=True, mstop=tables)
    table = []
    for n in range(16):
        c, q = n % NUM_CARRIERS, n // NUM_CARRIERS
        al = 4 if q % 2 == 0 else 8
        table.append(entry_word(16 * q, AL_CODE[al], c, 1 << (n % 4), prio=n % 3))

    # Most AL4 entries carry a DCI that only the armed stop ends. Every AL8 entry carries one
    # that the armed table would end too, so an AL8 decode that read the AL4 table shows, and
    # so does a rejected write of the AL8 table that got through.
    def slot_data():
        data = {addr: case.noise() for addr in used_addrs(table, cfg)}
        for n, word in enumerate(table):
            first, al, c, mask = word & 0xFF, 1 << ((word >> 8) & 7), (word >> 12) & 3, (word >> 16) & 0xF
            a = sizes[mask.bit_length() - 1]
            if al == 4 and n % 8 == 4:
                cces = case.dci(a, cfg[c][0][n % 8], al)
            else:
                cces = case.split_dci(a, cfg[c][0], cfg[c][1], n % 8, al, (True, MSTOP_TABLE_OFF),
                                      (True, tuple(armed)), LEVEL_SENSITIVE_ESN0[al])
            for i, llrs in enumerate(cces):
                data[cfg[c][3] + first + i] = llrs
        case.deliver(data)

    static_slots(case, table, slot_data,
                 [[("MSTOP_TABLE", own, MSTOP_SWITCH_REG, MSTOP_SWITCH_OFF, SWITCH_EARLY_DECODE)],
                  [("MSTOP_TABLE", other, MSTOP_SWITCH_REG, MSTOP_SWITCH_ARMED, LEVEL_SWITCH_MID[0])],
                  [("MSTOP_TABLE", own, MSTOP_SWITCH_REG, MSTOP_SWITCH_OFF, LEVEL_SWITCH_MID[1])],
                  [("MSTOP_TABLE", other, MSTOP_SWITCH_REG, MSTOP_SWITCH_ARMED, SWITCH_EARLY_DECODE)], []])
    return case


# Tables of the class cases: an armed table ends most decodes at moderate Es/N0, an off table
# none. Each table gets values of its own, so that a copy of the wrong one reads differently.
CLASS_ARMED = 0x010
CLASS_SIZES = [12, 20, 24, 36]
# K = 36, 44, 48 and 60 against these boundaries fall in classes 0 to 3, the last two on a
# boundary. Every level then has all four classes at a code rate where an armed table ends
# DCIs that an off table detects. At AL1 with K of 84 or more no Es/N0 was found for that.
CLASS_BOUNDS = (40, 48, 60)
# Where the search for a DCI that only an armed table ends starts at each level, in dB
CLASS_ESN0_TOP = {1: 8.0, 2: 5.0, 4: 3.0, 8: 1.0, 16: -1.0}
CLASS_ESN0_SPAN = 8.0
CLASS_ESN0_STEP = 0.5
CLASS_TRIES = 3
CLASS_LEVELS = (1, 2, 4, 8, 16)
# Clean AL1 DCIs of A = 52 on carrier 0 (in a size slot that its class jobs leave free) and
# A = 12 on carrier 1 that pace the engines in the last slot of mstop_classes
PACER_SIZES = (52, 12)
PACER_SIZE_INDEX = 1
PACER_FIRST = 40


def class_table(t, armed):
    return (CLASS_ARMED + t,) * MSTOP_STEPS if armed else (MSTOP_ENTRY_MAX - t,) * MSTOP_STEPS


def telling_cces(case, a, rntis, valid, tx, al, stops, runs_on):
    """CCEs of a DCI that the model detects under the table it runs on and ends early under the
    table that stops, searched downwards from an Es/N0 where both detect."""
    k, e = a + 24, 108 * al
    code = build_code(k, e)
    for esn0 in np.arange(CLASS_ESN0_TOP[al], CLASS_ESN0_TOP[al] - CLASS_ESN0_SPAN, -CLASS_ESN0_STEP):
        for _ in range(CLASS_TRIES):
            cces = case.dci(a, rntis[tx], al, float(esn0))
            ch = rate_recover(code, [v for cce in cces for v in cce])
            runs = [decode(DecodeJob(code.n_log, k, a, code.info_mask, ch, tuple(rntis), valid, True, table,
                                     BUILD["fast"]), record_events=False) for table in (runs_on, stops)]
            if runs[1].early and not runs[0].early and any(m.rnti_idx == tx for m in runs[0].matches):
                return cces
    raise RuntimeError(f"no DCI with A = {a}, AL{al} found that only the stopping table ends")


def class_layout(levels, carriers):
    """Entries of each level on each carrier, carrier p monitoring size p alone."""
    entries = []
    for c in carriers:
        first = 0
        for al in sorted(levels, reverse=True):
            entries.append(entry_word(first, AL_CODE[al], c, 1 << c, prio=(first + c) % 4))
            first += al
    return entries


def is_armed(table):
    return table[0] < MSTOP_ENTRY_MAX // 2


def class_slot(case, entries, cfg, mine, wrong):
    """Soft bits where each job's result under mine(al, k) differs from that under wrong(al, k),
    one of the two tables armed and the other off."""
    data = {addr: case.noise() for addr in used_addrs(entries, cfg)}
    for n, word in enumerate(entries):
        first, code, c = word & 0xFF, (word >> 8) & 7, (word >> 12) & 3
        al, a = 1 << code, cfg[c][2][c]
        pair = (mine(al, a + 24), wrong(al, a + 24))
        assert is_armed(pair[0]) != is_armed(pair[1])
        stops, runs_on = pair if is_armed(pair[0]) else pair[::-1]
        cces = telling_cces(case, a, cfg[c][0], cfg[c][1], n % 8, al, stops, runs_on)
        for i, llrs in enumerate(cces):
            data[cfg[c][3] + first + i] = llrs
    case.deliver(data)


def case_mstop_classes():
    """Jobs of every level and class in one slot, with twenty tables and the boundaries written
    while the block is disabled and idle (design review, A1). Neighbouring classes and levels get
    opposite tables, so a job that copied another class's or level's table, or a copy taken while
    the other engine's copy was pending, shows in its record and descriptors."""
    case = Case("mstop_classes", 130)
    case.bus(aw=10, w=10, b=4, gap=10, apb=2)
    cfg = {c: (case.random_rntis(), 0xFF, list(CLASS_SIZES), 64 * c, 64) for c in range(NUM_CARRIERS)}
    cfg[0][2][PACER_SIZE_INDEX] = PACER_SIZES[0]
    case.rings()
    for c, setting in cfg.items():
        case.carrier(c, *setting)
    tables = [class_table(t, (t // 4 + t % 4) % 2 == 0) for t in range(MSTOP_TABLE_COUNT)]
    case.start(et=True, mstop=tables, bounds=CLASS_BOUNDS)
    for t in range(MSTOP_TABLE_COUNT):
        case.r("MSTOP_TABLE", mstop_pair(tables[t], t % MSTOP_REGS), t, t % MSTOP_REGS)
    case.r("MSTOP_BOUNDS", sum(b << (8 * n) for n, b in enumerate(CLASS_BOUNDS)))

    # Each slot holds the 20 jobs, told apart from the neighbouring class and from the
    # neighbouring level in turn. The second slot runs them in the other priority order, with
    # AL1 first.
    def mine(al, k):
        return tables[mstop_table_index(al, k, CLASS_BOUNDS)]

    def next_class(al, k):
        t = mstop_table_index(al, k, CLASS_BOUNDS)
        return tables[t ^ 1]

    def next_level(al, k):
        t = mstop_table_index(al, k, CLASS_BOUNDS)
        return tables[t + 4 if t < 16 and t // 4 % 2 == 0 else t - 4]

    entries = class_layout(CLASS_LEVELS, range(NUM_CARRIERS))
    for slot, wrong in enumerate((next_class, next_level)):
        if slot:
            entries = [word ^ (3 << 24) for word in entries[::-1]]
        case.table(entries)
        class_slot(case, entries, cfg, mine, wrong)
        case.strobe()
        case.check()

    # Both engines start a decode in the same cycle, which the ports do not show. Two clean
    # AL1 DCIs decode to the end first, one on each engine, and their lengths differ by the
    # gap between their starts, so the two AL4 jobs queued behind them (classes 2 and 3,
    # one table armed and the other off) start together. The sizes were found with the
    # register file's cover point of both engines asking at once, on a default build with an
    # idle bus, so this holds only while the design's timing stays as it is.
    case.bus()
    entries = [entry_word(PACER_FIRST, AL_CODE[1], 0, 1 << PACER_SIZE_INDEX), entry_word(PACER_FIRST, AL_CODE[1], 1, 1),
               entry_word(PACER_FIRST, AL_CODE[4], 2, 1 << 2, prio=1), entry_word(PACER_FIRST, AL_CODE[4], 3, 1 << 3, prio=1)]
    case.table(entries)
    data = {addr: case.noise() for addr in used_addrs(entries, cfg)}
    for c, a in enumerate(PACER_SIZES):
        for i, llrs in enumerate(case.dci(a, cfg[c][0][0], 1)):
            data[cfg[c][3] + PACER_FIRST + i] = llrs
    for n, c in enumerate((2, 3)):
        a = cfg[c][2][c]
        own = mstop_table_index(4, a + 24, CLASS_BOUNDS)
        pair = (tables[own], tables[own ^ 1])
        stops, runs_on = pair if is_armed(pair[0]) else pair[::-1]
        for i, llrs in enumerate(telling_cces(case, a, cfg[c][0], cfg[c][1], 2 + n, 4, stops, runs_on)):
            data[cfg[c][3] + PACER_FIRST + i] = llrs
    case.deliver(data)
    case.strobe()
    case.check()
    return case


def case_mstop_static():
    """Table and boundary writes while the block is enabled, while a slot decodes and while it is
    disabled with work in flight all end with PSLVERR and change nothing, seen in the read-back
    and in the decodes. After the block is disabled and idle the same writes go through, with
    byte lanes, boundaries out of order and the next slot on the new tables (design review, A4)."""
    case = Case("mstop_static", 131)
    case.bus(aw=10, w=10, b=4, gap=10, apb=2)
    sizes = [24, 76, 24, 76]
    cfg = {c: (case.random_rntis(), 0xFF, list(sizes), 64 * c, 64) for c in range(NUM_CARRIERS)}
    case.rings()
    for c, setting in cfg.items():
        case.carrier(c, *setting)

    # K = 48 is class 0 under the first boundaries and class 1 under the second, K = 100 class 1
    # and then class 2. The table each job uses flips from armed to off or back, and at every
    # level some job also tells the new tables apart from the ones it would use if only the
    # boundaries or only the tables had changed.
    first_bounds, second_bounds = (60, 255, 255), (90, 255, 40)
    first = [class_table(t, t % 4 in (0, 3)) for t in range(MSTOP_TABLE_COUNT)]
    second = [class_table(t, t % 4 in (0, 2)) for t in range(MSTOP_TABLE_COUNT)]
    case.start(et=True, mstop=first, bounds=first_bounds)
    entries = class_layout((2, 4, 8), range(NUM_CARRIERS))
    case.table(entries)

    def first_table(al, k):
        return first[mstop_table_index(al, k, first_bounds)]

    def flipped(al, k):
        t = mstop_table_index(al, k, first_bounds)
        return class_table(t, not is_armed(first[t]))

    # enabled with nothing to do
    small = mstop_table_index(4, 48, first_bounds)
    large = mstop_table_index(4, 100, first_bounds)
    case.r("STATUS", 0, mask=STATUS_CFG_IDLE)
    case.w("MSTOP_TABLE", small, 0, mstop_pair(flipped(4, 48), 0))
    case.w("MSTOP_TABLE", large, 7, mstop_pair(flipped(4, 100), 7), strobe=0b0001)
    case.w("MSTOP_BOUNDS", value=bounds_word(second_bounds))
    case.r("MSTOP_TABLE", mstop_pair(first[small], 0), small, 0)
    case.r("MSTOP_TABLE", mstop_pair(first[large], 7), large, 7)
    case.r("MSTOP_BOUNDS", bounds_word(first_bounds))

    # While a slot decodes, every table that its jobs use is rewritten with the opposite kind,
    # early and late in the slot, and then the boundaries. Each job is told apart from its
    # flipped table.
    used = sorted({mstop_table_index(1 << ((word >> 8) & 7), sizes[(word >> 12) & 3] + 24, first_bounds)
                   for word in entries})
    class_slot(case, entries, cfg, first_table, flipped)
    case.strobe()
    offset = SWITCH_EARLY_DECODE
    for t in used:
        for i in range(MSTOP_REGS):
            case.timed_write("MSTOP_TABLE", t, mstop_pair(class_table(t, not is_armed(first[t])), i), offset, i)
            offset += 9 if t == used[0] else 40
    case.timed_write("MSTOP_BOUNDS", 0, bounds_word(second_bounds), offset)
    case.check()

    # disabled while the slot decodes: still no write until the block is idle
    class_slot(case, entries, cfg, first_table, flipped)
    case.strobe()
    case.w("CTRL", value=case.ctrl_word(enable=False))
    case.w("MSTOP_TABLE", small, 3, mstop_pair(flipped(4, 48), 3))
    case.w("MSTOP_BOUNDS", value=0)
    case.r("STATUS", 0, mask=STATUS_CFG_IDLE)
    case.check()
    case.r("MSTOP_TABLE", mstop_pair(first[small], 3), small, 3)
    case.r("MSTOP_BOUNDS", bounds_word(first_bounds))

    # idle: the second boundaries out of order, the tables partly through byte lanes, and an
    # ignored strobe between the writes, which leaves the block idle
    case.wait_idle()
    case.r("STATUS", STATUS_CFG_IDLE, mask=STATUS_CFG_IDLE)
    case.w("MSTOP_BOUNDS", value=0x00FF_FF00 | second_bounds[0], strobe=0b0001)
    case.w("MSTOP_BOUNDS", value=bounds_word(second_bounds), strobe=0b0110)
    case.w("MSTOP_BOUNDS", value=0xFFFF_FFFF, strobe=0b1000)
    case.r("MSTOP_BOUNDS", bounds_word(second_bounds))
    case.strobe()
    for t in range(MSTOP_TABLE_COUNT):
        for i in range(MSTOP_REGS):
            value = mstop_pair(second[t], i)
            if value == case.model.static_value("MSTOP_TABLE", t, i):
                continue
            if (t + i) % 3 == 0:
                case.w("MSTOP_TABLE", t, i, value | 0xF000_F000, strobe=0b0101)
                case.w("MSTOP_TABLE", t, i, value, strobe=0b1010)
            else:
                case.w("MSTOP_TABLE", t, i, value)
    for t in used:
        case.r("MSTOP_TABLE", mstop_pair(second[t], 5), t, 5)
    case.w("CTRL", value=case.ctrl_word(enable=True))

    # The next slot runs on the new tables, each job told apart from the old table of its old
    # class. The old boundaries with the new tables, or the other way round, each give at
    # least one job of every level the wrong kind of table.
    def second_table(al, k):
        return second[mstop_table_index(al, k, second_bounds)]

    for al in (2, 4, 8):
        for k in (48, 100):
            assert is_armed(second_table(al, k)) != is_armed(first_table(al, k))
        assert any(is_armed(second_table(al, k)) != is_armed(second[mstop_table_index(al, k, first_bounds)])
                   for k in (48, 100))
        assert any(is_armed(second_table(al, k)) != is_armed(first[mstop_table_index(al, k, second_bounds)])
                   for k in (48, 100))
    class_slot(case, entries, cfg, second_table, first_table)
    case.strobe()
    case.check()
    case.r("STATUS", 0, mask=STATUS_CFG_IDLE)
    return case


def case_margin_switch():
    case = Case("margin_switch", 124)
    case.bus(aw=10, w=10, b=4, gap=10, apb=2)
    sizes = [40, 60, 24, 100]
    cfg = four_carriers(case, sizes)
    base_setup(case, cfg, margin=MARGIN_SWITCH_HIGH)
    table = slot_table(16)

    def slot_data():
        for addr, llrs in slot_cces(case, table, cfg, sizes, every=1).items():
            case.cce(addr, llrs)
        case.sync()

    switch_slots(case, table, slot_data, "MARGIN_THRESH", 0, (MARGIN_SWITCH_HIGH, 0), SWITCH_EARLY_DECODE,
                 MARGIN_SWITCH_MID)
    return case


def mstop_pair(table, i):
    return table[2 * i] | (table[2 * i + 1] << 16)


def bounds_word(bounds):
    return sum(b << (8 * n) for n, b in enumerate(bounds))


def slot_cces(case, table, cfg, sizes, every):
    data = {addr: case.noise() for addr in used_addrs(table, cfg)}
    for first, a, rnti, al in dcis_for(table, cfg, sizes, every=every):
        for i, llrs in enumerate(case.dci(a, rnti, al)):
            data[first + i] = llrs
    return {addr: data[addr] for addr in sorted(data, key=lambda _: case.rng.random())}


# ----------------------------------------------------------------------------
# Random slots
# ----------------------------------------------------------------------------

def random_case(seed):
    case = Case(f"random{seed}", 1000 + seed)
    rng = case.rng
    case.bus(aw=int(rng.integers(10, 50)), w=int(rng.integers(10, 50)), b=int(rng.integers(2, 16)),
             gap=int(rng.integers(10, 50)), apb=int(rng.integers(1, 8)))
    cfg = {}
    for c in range(NUM_CARRIERS):
        sizes = [int(v) for v in rng.integers(12, 80, 4)]
        if rng.random() < 0.5:
            sizes[3] = sizes[1]
        cfg[c] = (case.random_rntis(), int(rng.integers(1, 256)), sizes, 64 * c, int(rng.integers(16, 65)))
    # The adaptive list is off after reset, and the odd seeds turn it on
    base_setup(case, cfg, margin=int(rng.integers(0, 3)), al=bool(seed % 2))
    slots = 4
    for slot in range(slots):
        count = int(rng.integers(4, 25))
        entries = []
        for _ in range(count):
            c = int(rng.integers(0, NUM_CARRIERS))
            al = int(rng.choice([1, 2, 4, 8, 16], p=[0.2, 0.25, 0.3, 0.15, 0.1]))
            first = al * int(rng.integers(0, max(1, cfg[c][4] // al)))
            mask = int(rng.integers(1, 16))
            code = AL_CODE[al] if rng.random() > 0.05 else 5
            entries.append(entry_word(first, code, c, mask, int(rng.integers(0, 4))))
        if count > 3 and rng.random() < 0.7:
            entries[-1] = entries[0] & ~(3 << 24) | (int(rng.integers(0, 4)) << 24)
        case.table(entries)
        addrs = used_addrs([e for e in entries if ((e >> 8) & 7) <= 4], cfg)
        if len(addrs) > 4:
            drop = set(int(a) for a in rng.choice(addrs, 2, replace=False))
            addrs = [a for a in addrs if a not in drop]
        dcis, taken = [], set()
        for word in entries:
            first, al_code, c, mask = word & 0xFF, (word >> 8) & 7, (word >> 12) & 3, (word >> 16) & 0xF
            if al_code > 4 or rng.random() < 0.4:
                continue
            al = 1 << al_code
            span = set(range(cfg[c][3] + first, cfg[c][3] + first + al))
            if span & taken or not span <= set(addrs) or first + al > cfg[c][4]:
                continue
            p = [q for q in range(4) if (mask >> q) & 1][int(rng.integers(0, bin(mask).count("1")))]
            a = cfg[c][2][p]
            if a + 24 > 108 * al:
                continue
            valid = [j for j in range(8) if (cfg[c][1] >> j) & 1]
            rnti = cfg[c][0][valid[int(rng.integers(0, len(valid)))]]
            taken |= span
            dcis.append((cfg[c][3] + first, a, rnti, al))
        case.fill(addrs, dcis)
        case.strobe()
        case.check()
    return case


# ----------------------------------------------------------------------------
# Soak slots
# ----------------------------------------------------------------------------

# The soak draws from seeds of its own, so that its cases never repeat the fixed random ones
SOAK_SEED_BASE = 50_000
SOAK_SCREEN_SEED_BASE = 60_000
SOAK_ESN0 = (-3.0, 6.0)
SOAK_BAD_SIZES = (0, 11, 141, 255)
SOAK_MARGINS = (0, 1, 2, 0x40, 0x80, 0x100)
# Screen thresholds at the ends of the range: 0 screens nothing, 3348 is the energy of a
# full-scale CCE and 4095 screens every set
SOAK_SCREEN_LIMITS = (0, 1, 2, 108 * 31, 108 * 31 + 1, SCREEN_THRESH_MAX)


def soak_mstop_pair(rng):
    first, second = (int(v) for v in rng.integers(0x040, MSTOP_ENTRY_MAX + 1, 2))
    return first | second << 16


def soak_sizes(rng):
    sizes = [int(rng.integers(12, 85)) if rng.random() < 0.7 else int(rng.integers(85, 141)) for _ in range(4)]
    if rng.random() < 0.3:
        sizes[int(rng.integers(0, 4))] = PBCH_A
    if rng.random() < 0.3:
        sizes[3] = sizes[1]
    if rng.random() < 0.05:
        sizes[int(rng.integers(0, 4))] = int(rng.choice(SOAK_BAD_SIZES))
    return sizes


def soak_carrier(case, c):
    rng = case.rng
    sizes = soak_sizes(rng)
    rntis = case.random_rntis()
    if rng.random() < 0.2:
        rntis[int(rng.integers(0, 8))] = rntis[int(rng.integers(0, 8))]
    valid = int(rng.integers(1, 256)) if rng.random() > 0.05 else 0
    return rntis, valid, sizes, 64 * c, int(rng.integers(8, 65))


def soak_entries(case, cfg, count=None):
    """A table of PDCCH and PBCH entries, with duplicates, entries that share a PBCH job and a
    few invalid ones."""
    rng = case.rng
    if count is None:
        count = int(rng.integers(0, 65)) if rng.random() < 0.1 else int(rng.integers(1, 33))
    entries = []
    for _ in range(count):
        c = int(rng.integers(0, NUM_CARRIERS))
        span, prio = cfg[c][4], int(rng.integers(0, 4))
        if rng.random() < 0.12:
            first = int(rng.integers(0, max(1, span - 7)))
            if rng.random() < 0.05:
                al, size_mask = int(rng.integers(0, 8)), int(rng.integers(0, 16))
                entries.append(pbch_word(first, c, prio, al=al, size_mask=size_mask))
            else:
                entries.append(pbch_word(first, c, prio))
            if PBCH_A in cfg[c][2] and rng.random() < 0.3:
                mask = 1 << cfg[c][2].index(PBCH_A) | int(rng.integers(0, 16))
                entries.append(entry_word(first, AL_CODE[8], c, mask, int(rng.integers(0, 4))))
            continue
        al = int(rng.choice([1, 2, 4, 8, 16], p=[0.2, 0.25, 0.3, 0.15, 0.1]))
        first = al * int(rng.integers(0, max(1, span // al)))
        if rng.random() < 0.03:
            first = span - al + 1
        mask = int(rng.integers(1, 16)) if rng.random() > 0.03 else 0
        code = AL_CODE[al] if rng.random() > 0.04 else int(rng.integers(5, 8))
        entries.append(entry_word(first, code, c, mask, prio))
    for n in range(1, len(entries)):
        if rng.random() < 0.1:
            entries[n] = entries[int(rng.integers(0, n))] & ~(3 << 24) | (int(rng.integers(0, 4)) << 24)
    return entries[:count]


def soak_deliver(case, bank, screen=False):
    """Soft bits of every CCE that the bank's table names, less a few, with DCIs and PBCHs at
    Es/N0 from clean to hopeless, and now and then a short packet. With screen, some sets are
    empty instead (see soak_empty_set). Returns the CCEs sent."""
    rng = case.rng
    cfg = {c: (car.rnti, car.rnti_valid, car.sizes, car.cce_base, car.cce_count) for c, car in enumerate(bank.carriers)}
    entries = bank.entries[:bank.count]
    addrs = [a for a in used_addrs([e for e in entries if ((e >> 8) & 7) <= 4], cfg) if a < 256]
    if len(addrs) > 4:
        drop = set(int(a) for a in rng.choice(addrs, int(rng.integers(0, 4)), replace=False))
        addrs = [a for a in addrs if a not in drop]
    data = {addr: case.noise() for addr in addrs}
    taken = set()
    for word in entries:
        first, al_code, c = word & 0xFF, (word >> 8) & 7, (word >> 12) & 3
        if al_code > 4 or rng.random() < 0.4:
            continue
        al = 1 << al_code
        base = cfg[c][3] + first
        span = set(range(base, base + al))
        if span & taken or not span <= set(data) or first + al > cfg[c][4]:
            continue
        if screen and rng.random() < 0.35:
            cces = soak_empty_set(case, word, cfg[c][2])
        else:
            cces = soak_codeword(case, word, cfg[c])
        if cces is None:
            continue
        taken |= span
        for i, llrs in enumerate(cces):
            data[base + i] = llrs
    if data and rng.random() < 0.03:
        data[sorted(data)[int(rng.integers(0, len(data)))]] = [0] * 108
    case.deliver(data)

    # A short packet leaves its CCE invalid unless a good copy follows
    if data and rng.random() < 0.1:
        addr = sorted(data)[int(rng.integers(0, len(data)))]
        case.bad_cce(addr, case.noise(), "SHORT", int(rng.integers(0, 6)))
        if rng.random() < 0.5:
            case.cce(addr, data[addr])
        case.sync()
    return data


def soak_codeword(case, word, carrier):
    """The CCEs of a PBCH or of a DCI for one of the entry's sizes, mostly for a valid RNTI, or
    None where the entry cannot carry one."""
    rng = case.rng
    al, mask, kind = 1 << ((word >> 8) & 7), (word >> 16) & 0xF, (word >> 28) & 1
    rntis, valid, sizes = carrier[0], carrier[1], carrier[2]
    esn0 = DCI_ESN0 if rng.random() < 0.7 else float(rng.uniform(*SOAK_ESN0))
    if kind:
        return case.pbch(esn0) if al == 8 else None
    picked = [q for q in range(4) if (mask >> q) & 1]
    if not picked:
        return None
    a = sizes[picked[int(rng.integers(0, len(picked)))]]
    if a < 12 or a > 140 or a + 24 > 108 * al:
        return None
    indices = [j for j in range(8) if (valid >> j) & 1]
    if indices and rng.random() > 0.05:
        rnti = rntis[indices[int(rng.integers(0, len(indices)))]]
    else:
        rnti = int(rng.integers(1, 0x10000))
    return case.dci(a, rnti, al, esn0)


def soak_empty_set(case, word, sizes):
    """An empty set for the pre-screen: all zero, quiet, or crafted one below, at or one above
    the limit T x AL of one of the entry's sizes under the thresholds and boundaries that the
    next turn takes."""
    rng = case.rng
    al_code, mask, kind = (word >> 8) & 7, (word >> 16) & 0xF, (word >> 28) & 1
    al = 1 << al_code
    style = str(rng.choice(["zero", "quiet", "edge"], p=[0.2, 0.4, 0.4]))
    if style == "zero":
        return [[0] * 108 for _ in range(al)]
    ks = [PBCH_A + 24] if kind else [sizes[p] + 24 for p in range(4) if (mask >> p) & 1]
    if style == "quiet" or not ks:
        return [quiet_cce(case) for _ in range(al)]
    k = ks[int(rng.integers(0, len(ks)))]
    limit = case.model.screen[4 * al_code + mstop_code_class(k, case.model.bounds)] * al
    energy = min(max(limit + int(rng.integers(-1, 2)), 0), al * 108 * 31)
    if energy > al * 2000:
        # crafted_set splits unevenly and could give one CCE more than 108 x 31
        return [crafted_cce(rng, energy // al + (i < energy % al)) for i in range(al)]
    return crafted_set(rng, energy, al)


def soak_strobe(case, data, state, commit):
    """The slot strobe: plain, held for two cycles, with a packet part-way in, on a TLAST beat,
    or in the access cycle of a COMMIT write. Returns how it was given."""
    rng = case.rng
    style = rng.random()
    if commit:
        case.strobe_write("COMMIT", 0, 0, 1, state)
        return "commit"
    if style < 0.05 and data:
        addr = sorted(data)[int(rng.integers(0, len(data)))]
        case.straddle(addr, case.noise(), int(rng.integers(1, 6)), state)
        return "packet"
    if style < 0.1 and data:
        addr = sorted(data)[int(rng.integers(0, len(data)))]
        case.last_beat_strobe(addr, case.noise(), state)
        return "packet"
    if style < 0.18:
        case.strobe(state, length=2)
        return "double"
    case.strobe(state)
    return "plain"


def soak_reset(case):
    """A reset at once, in a descriptor or record burst, or in a stream packet, now and then
    with an APB write held across it."""
    rng = case.rng
    hold = ("MARGIN_THRESH", int(rng.integers(0, 0x1000))) if rng.random() < 0.3 else None
    point = str(rng.choice(["NOW", "BURST", "PACKET"]))
    # Only a descriptor is a burst of several beats, so the reset waits for one that the
    # model says a walked slot writes
    if point == "BURST" and not any(desc.written for res in copy.deepcopy(case.model).finish()
                                    if res.mode == WALKED for desc in res.descs):
        point = "NOW"
    if point == "NOW":
        case.idle(int(rng.integers(0, 3000)))
    elif point == "PACKET":
        for addr in rng.choice(256, int(rng.integers(1, 4)), replace=False):
            case.cce(int(addr), case.noise())
    case.reset(int(rng.integers(0, 256)), case.noise(), point, point == "PACKET" and rng.random() < 0.5, hold)


def soak_case(seed, screen=False):
    """Random slots that also draw what random_case leaves out, such as PBCH entries, weak
    candidates, strobes that cut a slot or meet a stalled bus, resets, mid-slot writes of
    the live registers, and stop tables and boundaries written while the block is idle or,
    failing with PSLVERR, while it is not. With screen the pre-screen joins in, on its reset
    or random thresholds, with empty sets among the candidates and SCREEN_ENABLE switched in
    mid-slot and while the block is disabled."""
    if screen:
        case = Case(f"soak_screen{seed}", SOAK_SCREEN_SEED_BASE + seed)
        case.screen_counted = True
    else:
        case = Case(f"soak{seed}", SOAK_SEED_BASE + seed)
    rng = case.rng
    profile = int(rng.choice(3, p=[0.2, 0.55, 0.25]))
    if profile == 0:
        case.bus(b=int(rng.integers(0, 3)), gap=int(rng.integers(0, 10)), apb=1)
    elif profile == 1:
        case.bus(aw=int(rng.integers(10, 50)), w=int(rng.integers(10, 50)), b=int(rng.integers(2, 16)),
                 gap=int(rng.integers(10, 50)), apb=int(rng.integers(1, 8)))
    else:
        case.bus(aw=int(rng.integers(50, 90)), w=int(rng.integers(50, 90)), b=int(rng.integers(16, 64)),
                 gap=int(rng.integers(0, 60)), apb=int(rng.integers(1, 8)))

    # Configuration, written again after each reset
    cfg = {c: soak_carrier(case, c) for c in range(NUM_CARRIERS)}
    small_rings = rng.random() < 0.15
    rings = (int(rng.integers(1, 5)), int(rng.integers(2, 6))) if small_rings else (8, 9)
    static_writes = soak_static_writes(rng, screen=screen) if rng.random() < 0.3 else []
    live = dict(et=rng.random() < 0.7, margin=int(rng.choice(SOAK_MARGINS)), al=rng.random() < 0.5)
    irq = int(rng.integers(0, 0x40))
    thresholds = None
    live["screen"] = False
    if screen:
        live["screen"] = rng.random() < 0.85
        if rng.random() < 0.5:
            thresholds = soak_screen_thresholds(rng)

    def setup():
        case.rings(*rings)
        for c, setting in cfg.items():
            case.carrier(c, *setting)
        for write in static_writes:
            case.w(*write)
        case.start(et=live["et"], irq=irq, margin=live["margin"], al=live["al"], screen=live["screen"],
                   screen_thresh=thresholds)

    setup()
    slots = int(rng.integers(3, 8))
    cut_next = quick = held = extra_strobes = False
    for slot in range(slots):
        last = slot == slots - 1
        cutting, cut_next = cut_next, False
        quickly, quick = quick, False
        event = str(rng.choice(["none", "live", "hold", "cut", "reset", "queue"],
                               p=[0.33, 0.25, 0.13, 0.15, 0.08, 0.06]))
        if event == "queue" and (last or cutting or small_rings):
            event = "none"

        # The table: new, new with its commit in the strobe cycle, or the last one again. A
        # slot that the bus stalls gets a full table, so that its records cannot all be queued.
        # A quick cut strobes again with no table or soft bits in between, to meet the walk.
        choice = rng.random()
        strobe_commit = False
        if quickly:
            data = {}
        else:
            if rng.random() < 0.1:
                c = int(rng.integers(0, NUM_CARRIERS))
                cfg[c] = soak_carrier(case, c)
                case.carrier(c, *cfg[c])
            if slot == 0 or event == "queue" or choice < 0.85:
                case.table(soak_entries(case, cfg, 64 if event == "queue" else None))
            elif choice < 0.93:
                case.table(soak_entries(case, cfg), commit=False)
                strobe_commit = True

            # Soft bits for the bank that the strobe makes active, which a carrier written
            # without a commit does not reach
            data = soak_deliver(case, case.model.shadow if case.model.pending else case.model.active, screen)
            if rng.random() < 0.1:
                case.slverr(int(rng.integers(1, 4)))

        if event == "queue":
            case.awhold(True)
        strobe = soak_strobe(case, data, "cut" if cutting else "idle", strobe_commit)
        if cutting and held:
            case.idle(int(rng.integers(0, 300)))
            case.awhold(False)

        # What meets the slot while it decodes. A live write is timed from one strobe cycle, and
        # a strobe on a packet holds the script until the stream is empty, too late for the
        # early write cycles.
        if event == "live" and strobe in ("plain", "commit") and not (cutting or extra_strobes or small_rings):
            soak_live_write(case, live, screen)
        elif event == "hold":
            case.awhold(True)
            case.idle(int(rng.integers(100, 4000)))
            case.awhold(False)
        elif event == "queue":
            case.idle(int(rng.integers(2000, 4000)))
            waiting = soak_entries(case, cfg, int(rng.integers(0, 6)))
            case.table(waiting)
            for _ in range(int(rng.integers(1, 7))):
                soak_deliver(case, case.model.shadow, screen)
                case.strobe("stalled")
                case.idle(int(rng.integers(100, 400)))
            case.awhold(False)
        elif event == "cut" and not (last or cutting or small_rings):
            quick = rng.random() < 0.3
            held = not quick and rng.random() < 0.5
            if held:
                case.awhold(True)
            case.idle(int(rng.integers(17, 60)) if quick else int(rng.integers(20, 3000)))
            cut_next = True
            continue
        elif event == "reset" and not last:
            soak_reset(case)
            if screen:
                entry = int(rng.integers(0, MSTOP_TABLE_COUNT))
                case.r("CTRL", case.model.ctrl_value())
                case.r("SCREEN_THRESH", SCREEN_THRESH_RESET[entry], entry)
            setup()
            extra_strobes = True
            continue
        case.check()
        extra_strobes = False

        # A static write while the block is enabled fails
        if rng.random() < (0.2 if screen else 0.05):
            register, i, j, value, _, strobe = soak_static_writes(rng, 1, screen)[0]
            case.w(register, i, j, value, strobe=strobe)
            if screen:
                case.r(register, case.model.static_value(register, i, j), i, j)

        # The block disabled for a while, with soft bits and a strobe that it ignores, and now and
        # then new tables or boundaries once it is idle. That strobe is seen at the port, so the
        # next slot gets no live write.
        if not last and rng.random() < (0.2 if screen else 0.08):
            case.w("CTRL", value=case.ctrl_word(enable=False, et=live["et"], al=live["al"], screen=live["screen"]))
            if rng.random() < 0.6:
                case.wait_idle()
                for write in soak_static_writes(rng, screen=screen):
                    case.w(*write)
                if screen and rng.random() < 0.5:
                    case.tables(screen=soak_screen_thresholds(rng))
            soak_deliver(case, case.model.active, screen)
            case.strobe()
            if screen and rng.random() < 0.3:
                live["screen"] = not live["screen"]
            case.w("CTRL", value=case.ctrl_word(enable=True, et=live["et"], al=live["al"], screen=live["screen"]))
            extra_strobes = True
    case.r("SLOT_COUNT", case.model.slot_count)
    return case


def soak_static_writes(rng, count=None, screen=False):
    """Writes of metric-stop table registers and now and then of the boundaries, some through
    part of the byte lanes, as (register, i, j, value, err, strobe). With screen, screen
    thresholds are among them."""
    writes = []
    for _ in range(count or int(rng.integers(1, 9))):
        strobe = 0xF if rng.random() < 0.8 else int(rng.integers(1, 16))
        if screen and rng.random() < 0.4:
            value = soak_screen_thresholds(rng, 1)[0] | int(rng.integers(0, 0x10000)) << 16
            writes.append(("SCREEN_THRESH", int(rng.integers(0, MSTOP_TABLE_COUNT)), 0, value, 0, strobe))
        elif rng.random() < 0.2:
            bounds = sorted(int(v) for v in rng.integers(36, 170, 3))
            if rng.random() < 0.2:
                rng.shuffle(bounds)
            writes.append(("MSTOP_BOUNDS", 0, 0, bounds_word(bounds), 0, strobe))
        else:
            writes.append(("MSTOP_TABLE", int(rng.integers(0, MSTOP_TABLE_COUNT)), int(rng.integers(0, MSTOP_REGS)),
                           soak_mstop_pair(rng), 0, strobe))
    return writes


def soak_screen_thresholds(rng, count=MSTOP_TABLE_COUNT):
    """Screen thresholds, mostly within half of the reset ones either way, some anywhere up to a
    full-scale CCE, and a few at the ends of the range."""
    values = []
    for t in range(count):
        style = rng.random()
        if style < 0.1:
            values.append(int(rng.choice(SOAK_SCREEN_LIMITS)))
        elif style < 0.3:
            values.append(int(rng.integers(0, 108 * 31 + 1)))
        else:
            centre = SCREEN_THRESH_RESET[int(rng.integers(0, MSTOP_TABLE_COUNT))] or 500
            values.append(int(rng.integers(centre // 2, centre * 3 // 2 + 1)))
    return values


def soak_live_write(case, live, screen=False):
    """One write of a live register at a random cycle of the slot, or of a static one, which
    fails. A write that the model cannot give results for (a MARGIN_THRESH write that meets a
    job with two matches) is taken back. With screen a CTRL write may switch SCREEN_ENABLE
    instead, which the next turn takes."""
    rng = case.rng
    register = str(rng.choice(["CTRL", "MARGIN_THRESH", "MSTOP_TABLE", "MSTOP_BOUNDS"], p=[0.35, 0.35, 0.2, 0.1]))
    reach = rng.random()
    if reach < 0.3:
        offset = SWITCH_EARLY_DECODE
    else:
        offset = int(rng.integers(SWITCH_EARLY_DECODE + 1, 1500 if reach < 0.7 else 6000))
    saved_model, saved_lines = copy.deepcopy(case.model), len(case.lines)
    changed = dict(live)
    if register == "CTRL":
        if screen and rng.random() < 0.5:
            field = "screen"
        else:
            field = "al" if rng.random() < 0.5 else "et"
        changed[field] = not live[field]
        case.timed_write("CTRL", 0, case.ctrl_word(et=changed["et"], al=changed["al"], screen=changed["screen"]),
                         offset)
    elif register == "MARGIN_THRESH":
        changed["margin"] = int(rng.choice([m for m in SOAK_MARGINS if m != live["margin"]]))
        case.timed_write("MARGIN_THRESH", 0, changed["margin"], offset)
    else:
        register, i, j, value, _, _ = soak_static_writes(rng, 1, screen)[0]
        case.timed_write(register, i, value, offset, j)
    try:
        copy.deepcopy(case.model).finish()
    except AssertionError:
        case.model = saved_model
        del case.lines[saved_lines:]
        return
    live.update(changed)


def case_gate():
    """Short case for the gate-level netlist: reset values, register read-back and two AL1
    decodes, whose N = 128 fits the reduced build."""
    case = Case("gate", 120)
    case.r("ID", ID_VALUE)
    case.r("CTRL", case.model.ctrl_value())
    case.r("IRQ_ENABLE", 0)
    case.r("SLOT_COUNT", 0)
    case.r("STAT_WR_IDX", 0)
    sizes = [40, 60, 24, 100]
    rntis = case.random_rntis()
    base_setup(case, {0: (rntis, 0xFF, sizes, 0, 8)})
    case.r("DESC_BASE_LO", DESC_BASE & 0xFFFFFFFF)
    case.r("DESC_BASE_HI", DESC_BASE >> 32)
    case.r("STAT_SIZE_LOG", 9)
    case.r("CAR_RNTI", rntis[5], 0, 5)
    case.r("CAR_SIZES", sum(a << (8 * p) for p, a in enumerate(sizes)))
    case.r("CAR_CCE_COUNT", 8)
    case.r("CTRL", case.model.ctrl_value())
    entries = [entry_word(0, AL_CODE[1], 0, 0b0001), entry_word(1, AL_CODE[1], 0, 0b0100, prio=1)]
    case.table(entries)
    case.r("ENTRY", entries[1], 1)
    case.r("TABLE_COUNT", len(entries))
    case.fill(range(0, 2), [(0, 40, rntis[2], 1)])
    case.strobe()
    case.check()
    case.r("SLOT_COUNT", 1)
    return case


def case_gate_levels():
    """Every aggregation level on the reduced build. Its mother code stops at N = 128, so
    AL2 and above repeat the codeword, up to 13.5 times at AL16."""
    case = Case("gate_levels", 122)
    case.bus(aw=20, w=20, b=6, gap=10, apb=3)
    sizes = [24, 40, 60, 100]
    rntis = case.random_rntis()
    base_setup(case, {1: (rntis, 0xFF, sizes, 64, 48)})
    entries, dcis = [], []
    layout = [(1, 0, 24), (2, 2, 40), (4, 4, 60), (8, 8, 40), (16, 16, 100)]
    for n, (al, first, a) in enumerate(layout):
        entries.append(entry_word(first, AL_CODE[al], 1, 1 << sizes.index(a), prio=n % 4))
        dcis.append((64 + first, a, rntis[(3 * n + 1) % 8], al))
    entries.append(entry_word(32, AL_CODE[16], 1, 0b1110, prio=2))
    case.table(entries)
    case.fill(range(64, 112), dcis)
    case.strobe()
    case.check()
    return case


def case_gate_pending():
    """A strobe while the first slot's results wait on a held write address channel, so
    the jobs still pending are dropped with overrun."""
    case = Case("gate_pending", 123)
    case.bus(aw=10, w=10, b=4, gap=10, apb=3)
    sizes = [40, 60, 24, 100]
    cfg = {c: (case.random_rntis(), 0xFF, sizes, 32 * c, 32) for c in range(2)}
    base_setup(case, cfg)
    entries = [entry_word(2 * (n // 2), AL_CODE[2], n % 2, 1 << (n % 3), prio=n % 3) for n in range(8)]
    case.table(entries)
    case.fill(used_addrs(entries, cfg), dcis_for(entries, cfg, sizes, every=2, al=2))
    case.awhold(True)
    case.strobe()
    case.idle(1200)
    case.fill(used_addrs(entries, cfg), dcis_for(entries, cfg, sizes, every=3, al=2))
    case.strobe("cut")
    case.idle(200)
    case.awhold(False)
    case.check()
    case.r("SLOT_COUNT", 2)
    return case


def case_gate_ring():
    """Status and descriptor rings too small for the slot, so records and descriptors are
    dropped at the full rings, then a slot that fits once software has read them."""
    case = Case("gate_ring", 124)
    case.bus(aw=20, w=20, b=6, gap=10, apb=3)
    sizes = [40, 60, 24, 100]
    cfg = {c: (case.random_rntis(), 0xFF, sizes, 32 * c, 32) for c in range(2)}
    base_setup(case, cfg, desc_log=1, stat_log=2)
    entries = [entry_word(2 * (n // 2), AL_CODE[2], n % 2, 1 << (n % 3), prio=n % 3) for n in range(7)]
    case.table(entries)
    case.fill(used_addrs(entries, cfg), dcis_for(entries, cfg, sizes, every=2, al=2))
    case.strobe()
    case.check()
    case.r("ERR_STAT_OVF", 3)
    case.table(entries[:3])
    case.fill(used_addrs(entries[:3], cfg), dcis_for(entries[:3], cfg, sizes, every=2, al=2))
    case.strobe()
    case.check()
    return case


# ----------------------------------------------------------------------------
# PBCH entries
# ----------------------------------------------------------------------------

def pbch_carriers(case, sizes=(40, 60, 24, 100)):
    """Four carriers with a 48-CCE CORESET each and their PBCH at CCEs 48 to 55."""
    return {c: (case.random_rntis(), 0xFF, list(sizes), 64 * c, 56) for c in range(NUM_CARRIERS)}


def pbch_slot(cfg, sizes, detect, prio_shift=0):
    """Six AL4 PDCCH entries and one PBCH entry a carrier, PBCH entries in the middle of the table.
    Returns the entries, the DCIs and the first addresses of the PBCHs that are sent."""
    entries, dcis, pbchs = [], [], []
    for c in range(NUM_CARRIERS):
        base, rntis = cfg[c][3], cfg[c][0]
        for n in range(6):
            first = 4 * n + 8 * (c & 1)
            entries.append(entry_word(first, AL_CODE[4], c, 1 << ((n + c) % 4), prio=(n + prio_shift) % 4))
            if (n + c) % 3 == 0:
                dcis.append((base + first, sizes[(n + c) % 4], rntis[(n + 2 * c) % 8], 4))
        entries.insert(len(entries) - 3, pbch_word(48, c, prio=(c + prio_shift) % 4))
        if (detect >> c) & 1:
            pbchs.append(base + 48)
    return entries, dcis, pbchs


def case_pbch_mix():
    """PBCH and PDCCH entries of four carriers in one slot, early termination on and then off."""
    case = Case("pbch_mix", 121)
    case.bus(aw=20, w=20, b=6, gap=20, apb=3)
    sizes = [40, 60, 24, 100]
    cfg = pbch_carriers(case, sizes)
    base_setup(case, cfg)
    for slot, (detect, et) in enumerate(((0b1011, True), (0b0110, True), (0b1101, False))):
        if slot == 2:
            case.w("CTRL", value=case.ctrl_word(et=False))
        entries, dcis, pbchs = pbch_slot(cfg, sizes, detect, prio_shift=slot)
        case.table(entries)
        case.fill(used_addrs(entries, cfg), dcis, pbchs)
        case.strobe()
        case.check()
    case.r("SLOT_COUNT", 3)
    return case


def case_pbch_four_sizes():
    """A carrier monitoring four DCI sizes keeps all of them when it also decodes its PBCH."""
    case = Case("pbch_four_sizes", 122)
    case.bus(aw=20, w=20, b=6, gap=20, apb=3)
    sizes = [40, 44, 57, 60]
    rntis = case.random_rntis()
    base_setup(case, {2: (rntis, 0xFF, sizes, 128, 56)})
    entries = [entry_word(0, AL_CODE[4], 2, 0b1111), entry_word(4, AL_CODE[4], 2, 0b1111, prio=1),
               pbch_word(48, 2, prio=1), entry_word(8, AL_CODE[8], 2, 0b0101), entry_word(16, AL_CODE[8], 2, 0b1010),
               entry_word(24, AL_CODE[2], 2, 0b0001, prio=2)]
    dcis = [(128, 40, rntis[0], 4), (132, 44, rntis[1], 4), (136, 57, rntis[2], 8), (144, 60, rntis[3], 8)]
    case.table(entries)
    case.fill(range(128, 184), dcis, [128 + 48])
    case.strobe()
    case.check()
    # the same carrier with noise on the PBCH
    case.fill(range(128, 184), dcis[1:3])
    case.strobe()
    case.check()
    case.r("CAR_SIZES", sum(a << (8 * p) for p, a in enumerate(sizes)), 2)
    return case


def case_pbch_shared():
    """A PBCH entry and an AL8 PDCCH entry with A = 32 over the same CCEs share one decode, and each
    entry's record counts only its own kind of match."""
    case = Case("pbch_shared", 123)
    case.bus(aw=20, w=20, b=6, gap=20, apb=3)
    sizes = [40, 32, 24, 100]
    rntis = case.random_rntis()
    base_setup(case, {1: (rntis, 0xFF, sizes, 64, 64)})
    # the PBCH entry first in one pair and second in the other, so the descriptor names the
    # lowest entry of either kind
    entries = [pbch_word(0, 1, prio=2), entry_word(0, AL_CODE[8], 1, 0b0010, prio=3),
               entry_word(8, AL_CODE[8], 1, 0b0011, prio=1), pbch_word(8, 1, prio=0),
               entry_word(16, AL_CODE[8], 1, 0b0010), pbch_word(16, 1), pbch_word(24, 1), pbch_word(24, 1, prio=3)]
    case.table(entries)
    # slot 1: a PBCH in the first pair, 32-bit DCIs in the second and third, and a PBCH named twice
    case.fill(range(64, 96), [(72, 32, rntis[5], 8), (80, 32, rntis[2], 8)], [64, 88])
    case.r("CNT_SLOT", 0)
    case.strobe()
    case.check()
    # slot 2: the kinds swapped over the same entries
    case.fill(range(64, 96), [(64, 32, rntis[1], 8)], [72, 80])
    case.strobe()
    case.check()
    # slot 3: noise everywhere, with early termination off
    case.w("CTRL", value=case.ctrl_word(et=False))
    case.fill(range(64, 96))
    case.strobe()
    case.check()
    return case


def case_pbch_region_end():
    """PBCH regions at the end of a carrier's CCE range and at the end of the store."""
    case = Case("pbch_region_end", 124)
    case.bus(aw=20, w=20, b=6, gap=20, apb=3)
    sizes = [40, 60, 24, 100]
    cfg = {0: (case.random_rntis(), 0xFF, sizes, 0, 56), 1: (case.random_rntis(), 0x3F, sizes, 56, 48),
           3: (case.random_rntis(), 0xFF, sizes, 240, 16)}
    base_setup(case, cfg)
    entries = [entry_word(0, AL_CODE[16], 0, 0b0001), entry_word(32, AL_CODE[16], 0, 0b0010),
               pbch_word(48, 0),         # ends exactly at CCE_COUNT = 56
               pbch_word(49, 0),         # one CCE past it
               pbch_word(48, 1),         # a 48-CCE count that leaves out the PBCH CCEs
               pbch_word(0, 1),          # inside the 48-CCE region
               pbch_word(8, 3),          # ends at store address 256
               entry_word(0, AL_CODE[8], 3, 0b0001, prio=1)]
    case.table(entries)
    case.fill(range(0, 104), [(0, 40, cfg[0][0][3], 16)], [48, 56])
    case.fill(range(240, 256), [(240, 40, cfg[3][0][6], 8)], [248])
    case.strobe()
    case.check()
    return case


def case_pbch_invalid():
    """PBCH entries with a bad form: AL other than 8, a size mask, and reasons of both kinds."""
    case = Case("pbch_invalid", 125)
    case.bus(aw=20, w=20, b=6, gap=20, apb=3)
    rntis = case.random_rntis()
    base_setup(case, {0: (rntis, 0xFF, [40, 10, 141, 85], 0, 64)})
    entries = [
        pbch_word(0, 0, al=AL_CODE[1]),                   # pbch_form
        pbch_word(0, 0, al=AL_CODE[4]),                   # pbch_form
        pbch_word(0, 0, al=AL_CODE[16]),                  # pbch_form
        pbch_word(0, 0, al=5),                            # bad_al and pbch_form
        pbch_word(0, 0, al=7, size_mask=0b1111),          # bad_al and pbch_form
        pbch_word(8, 0, size_mask=0b0001),                # pbch_form
        pbch_word(8, 0, size_mask=0b1110),                # pbch_form, no size reasons for PBCH
        pbch_word(62, 0, al=AL_CODE[4], size_mask=0b0001),  # pbch_form and cce_range
        pbch_word(58, 0),                                 # cce_range
        pbch_word(16, 0),                                 # missing CCE
        pbch_word(8, 0),                                  # valid
        entry_word(0, AL_CODE[8], 0, 0b0000),             # empty_mask of a PDCCH entry
        entry_word(0, AL_CODE[1], 0, 0b1000),             # k_above_e of a PDCCH entry
        pbch_word(24, 0, al=AL_CODE[8]),                  # valid, noise
        entry_word(0, AL_CODE[8], 0, 0b0001),             # valid PDCCH entry
    ]
    case.table(entries)
    case.r("ENTRY", entries[5], 5)
    addrs = [a for a in range(0, 32) if a != 19]
    case.fill(addrs, [(0, 40, rntis[2], 8)], [8])
    case.strobe()
    case.check()
    return case


def case_pbch_strobe_pending():
    """A strobe while PBCH jobs are queued behind a stalled bus."""
    case = Case("pbch_strobe_pending", 126)
    case.bus(aw=10, w=10, b=4, gap=10, apb=3)
    sizes = [40, 60, 24, 100]
    cfg = pbch_carriers(case, sizes)
    base_setup(case, cfg)
    entries, dcis, pbchs = pbch_slot(cfg, sizes, 0b1111)
    case.table(entries)
    case.fill(used_addrs(entries, cfg), dcis, pbchs)
    case.awhold(True)
    case.strobe()
    case.idle(3000)
    entries, dcis, pbchs = pbch_slot(cfg, sizes, 0b0101, prio_shift=1)
    case.table(entries)
    case.fill(used_addrs(entries, cfg), dcis, pbchs)
    case.strobe("cut")
    case.idle(200)
    case.awhold(False)
    case.check()
    case.fill(used_addrs(entries, cfg), dcis, pbchs)
    case.strobe()
    case.check()
    case.r("SLOT_COUNT", 3)
    return case


def case_pbch_reset():
    """Resets while PBCH jobs decode: once the first PBCH descriptor burst is part-way out, and
    a few hundred cycles after a strobe."""
    case = Case("pbch_reset", 127)
    case.bus(aw=30, w=30, b=8, gap=10, apb=3)
    sizes = [40, 60, 24, 100]
    cfg = pbch_carriers(case, sizes)
    base_setup(case, cfg)
    table = [pbch_word(48, c, prio=c % 2) for c in range(NUM_CARRIERS)]
    case.table(table)
    case.fill(used_addrs(table, cfg), pbchs=[64 * c + 48 for c in range(NUM_CARRIERS)])
    case.strobe()

    first = cfg[0][3] + 48
    pbch = case.pbch()
    case.reset(first, pbch[0], when="BURST")
    for reg, value in (("ID", ID_VALUE), ("CTRL", case.model.ctrl_value()), ("SLOT_COUNT", 0), ("DESC_WR_IDX", 0),
                       ("STAT_WR_IDX", 0), ("TABLE_COUNT", 0), ("STATUS", STATUS_CFG_IDLE), ("ENTRY", 0)):
        case.r(reg, value)
    base_setup(case, cfg)
    table = [pbch_word(48, 0), entry_word(0, AL_CODE[4], 1, 0b0001), pbch_word(48, 1)]
    case.table(table)
    for i in range(1, 8):
        case.cce(first + i, pbch[i])
    case.fill([a for a in used_addrs(table, cfg) if a not in range(first, first + 8)], [(64, 40, cfg[1][0][4], 4)],
              [64 + 48])
    case.strobe()
    case.check()

    # reset in the middle of the decodes of a PBCH-only slot
    table = [pbch_word(48, c) for c in range(NUM_CARRIERS)]
    case.table(table)
    case.fill(used_addrs(table, cfg), pbchs=[64 * c + 48 for c in range(NUM_CARRIERS)])
    case.strobe()
    case.idle(400)
    second = cfg[2][3] + 48
    pbch = case.pbch()
    case.reset(second, pbch[0])
    case.r("ENTRY", 0, 0)
    base_setup(case, cfg)
    table = [pbch_word(48, 2, prio=3), pbch_word(48, 3)]
    case.table(table)
    for i in range(1, 8):
        case.cce(second + i, pbch[i])
    case.fill(range(64 * 3 + 48, 64 * 3 + 56), pbchs=[64 * 3 + 48])
    case.strobe()
    case.check()
    case.r("SLOT_COUNT", 1)
    return case


def case_pbch_et_switch():
    """CTRL.ET_ENABLE written while PBCH jobs decode, at the write cycles of et_switch."""
    case = Case("pbch_et_switch", 128)
    case.bus(aw=10, w=10, b=4, gap=10, apb=2)
    cfg = pbch_carriers(case)
    case.rings()
    for c, setting in cfg.items():
        case.carrier(c, *setting)
    case.start(et=False, mstop=ET_SWITCH_MSTOP)
    table = [pbch_word(8 * (n // NUM_CARRIERS), n % NUM_CARRIERS, prio=n % 3) for n in range(16)]

    def slot_data():
        data = {addr: case.noise() for addr in used_addrs(table, cfg)}
        for n, word in enumerate(table):
            if n % 4 == 3:
                continue
            base = cfg[n % NUM_CARRIERS][3] + (word & 0xFF)
            for i, llrs in enumerate(case.et_sensitive_pbch(ET_SWITCH_MSTOP)):
                data[base + i] = llrs
        case.deliver(data)

    switch_slots(case, table, slot_data, "CTRL", 0, (case.ctrl_word(et=False), case.ctrl_word(et=True)),
                 SWITCH_EARLY_DECODE, ET_SWITCH_MID)
    return case


def case_pbch_lost_desc():
    """Shared PBCH and PDCCH jobs write more descriptors than a ring of four holds, so the lost_desc bit
    of each entry must count only the lost descriptors of its own kind."""
    case = Case("pbch_lost_desc", 129)
    case.bus(aw=20, w=20, b=6, gap=10, apb=3)
    sizes = [40, 32, 24, 100]
    rntis = case.random_rntis()
    base_setup(case, {1: (rntis, 0xFF, sizes, 64, 64)}, desc_log=2)
    # each AL8 set of the carrier named by a PBCH entry and a PDCCH entry with A = 32, in either order
    entries = []
    for n in range(8):
        pair = [pbch_word(8 * n, 1, prio=n % 4), entry_word(8 * n, AL_CODE[8], 1, 0b0010, prio=(n + 1) % 4)]
        entries += pair if n % 2 else pair[::-1]
    case.table(entries)
    # eight descriptors, then six, with the kinds swapped between the sets
    for pbch_sets, dci_sets in ((range(0, 8, 2), range(1, 8, 2)), ((1, 3, 7), (0, 2, 4))):
        dcis = [(64 + 8 * n, 32, rntis[n], 8) for n in dci_sets]
        case.fill(range(64, 128), dcis, [64 + 8 * n for n in pbch_sets])
        case.strobe()
        case.check()
    return case


# ----------------------------------------------------------------------------
# Adaptive list
# ----------------------------------------------------------------------------

# Where the searches for candidates that only the second pass finds start, and how many
# draws each Es/N0 step gets
WEAK_DCI_ESN0 = {4: (-2.0, -3.0, -4.0, -5.0, -6.0, -7.0, -8.0), 8: (-5.0, -6.0, -7.0, -8.0, -9.0)}
WEAK_PBCH_ESN0 = (-6.0, -7.0, -8.0, -9.0)
WEAK_TRIES = 60
# Mid-slot write cycles of the AL_ENABLE and MARGIN_THRESH switches. They were placed from
# the model's pass lengths, with no RTL run behind them, so that some jobs of a slot of
# sixteen AL4 jobs are taken before the write and some after it.
AL_SWITCH_MID = (1400, 2400)
AL_MARGIN_SWITCH_MID = (1400, 2400)
# A margin threshold that refuses the weaker second-pass matches of al_mix. A clean first-pass
# match of these sizes has a margin of about 127.
AL_MIX_MARGIN = 0x040
# A gate entry inside the range of the gate study's statistics, where the compare can go
# either way
GATE_MIDDLE = 0x400


def job_passes(case, cces, a, al, rntis, valid, *, dci=True, pbch=False, et=True, margin=0, gate=GATE_ENTRIES_RESET,
               mstop=MSTOP_TABLES_RESET, bounds=MSTOP_BOUNDS_RESET):
    """Both passes of a candidate as a default-build job with the adaptive list on would run them."""
    k, e = a + 24, 108 * al
    code = build_code(k, e)
    ch = rate_recover(code, [v for cce in cces for v in cce])
    job = DecodeJob(code.n_log, k, a, code.info_mask, ch, tuple(rntis), valid, et, fast=BUILD["fast"], dci=dci,
                    pbch=pbch, al=al, mstop_tables=tables_key(mstop), mstop_bounds=tuple(bounds))
    entry = gate[mstop_table_index(al, k, bounds)]
    return adaptive.decode_job(job, adaptive.Settings(et_enable=et, adaptive=True, margin_thresh=margin),
                               gate_rule(entry))


def found(result, tx):
    """tx is an RNTI index, or None for the PBCH hypothesis."""
    return any((m.pbch if tx is None else m.rnti_idx == tx and not m.pbch) for m in result.reported)


def escalated_dci(case, a, rntis, valid, tx, al, et=True, pbch=False):
    """CCEs of a DCI that the first pass misses and the second pass finds."""
    for esn0 in WEAK_DCI_ESN0[al]:
        for _ in range(WEAK_TRIES):
            cces = case.dci(a, rntis[tx], al, esn0)
            res = job_passes(case, cces, a, al, rntis, valid, pbch=pbch, et=et)
            if res.escalated and found(res, tx):
                return cces
    raise RuntimeError(f"no DCI with A = {a}, AL{al} found that only the second pass finds")


def escalated_pbch(case, rntis, valid, et=True, dci=False):
    """The eight packets of a PBCH that the first pass misses and the second pass finds."""
    for esn0 in WEAK_PBCH_ESN0:
        for _ in range(WEAK_TRIES):
            cces = case.pbch(esn0)
            res = job_passes(case, cces, PBCH_A, 8, rntis, valid, dci=dci, pbch=True, et=et)
            if res.escalated and found(res, None):
                return cces
    raise RuntimeError("no PBCH found that only the second pass finds")


def last_results(case):
    """Model results of the slots that the next check closes, without closing them."""
    return copy.deepcopy(case.model).finish()


def assert_mix(case, want):
    """In a build with the adaptive list, the pending slots hold jobs of every kind named in want:
    first (found by the first pass), second (found after escalating), missed (escalated, not
    found) and kept (neither found nor escalated)."""
    if not adaptive_built():
        return
    kinds = set()
    for res in last_results(case):
        for job in res.jobs:
            r = job.result
            if r is None:
                continue
            if r.passed:
                kinds.add("second" if r.escalated else "first")
            else:
                kinds.add("missed" if r.escalated else "kept")
    missing = set(want) - kinds
    assert not missing, f"case {case.name}: no job of kind {', '.join(sorted(missing))}"


def mixed_slot_data(case, table, cfg, sizes, et=True, quiet=False):
    """Soft bits for a slot of AL4 entries: in turn a DCI that only the second pass finds, one
    that the first pass finds, noise, and a DCI that neither pass may find. With quiet, an
    entry over quiet CCEs, which the screen retires, comes before the weak DCI."""
    kinds = ("second", "first", "quiet", "weak", "noise") if quiet else ("second", "first", "noise", "weak")
    data = {addr: case.noise() for addr in used_addrs(table, cfg)}
    for n, word in enumerate(table):
        first, c, mask = word & 0xFF, (word >> 12) & 3, (word >> 16) & 0xF
        a = sizes[mask.bit_length() - 1]
        rntis, valid, tx = cfg[c][0], cfg[c][1], n % 8
        kind = kinds[n % len(kinds)]
        if kind == "second":
            cces = escalated_dci(case, a, rntis, valid, tx, 4, et=et)
        elif kind == "first":
            cces = case.dci(a, rntis[tx], 4)
        elif kind == "quiet":
            cces = [quiet_cce(case) for _ in range(4)]
        elif kind == "weak":
            cces = case.dci(a, rntis[tx], 4, WEAK_DCI_ESN0[4][-1])
        else:
            continue
        for i, llrs in enumerate(cces):
            data[cfg[c][3] + first + i] = llrs
    case.deliver(data)


def case_al_mix():
    """Jobs that the first pass finds, jobs found only after escalating and escalated jobs that
    stay undetected in one slot, with early termination on, then off, then with a MARGIN_THRESH
    that refuses some matches."""
    case = Case("al_mix", 140)
    case.bus(aw=20, w=20, b=6, gap=10, apb=3)
    sizes = [40, 60, 24, 100]
    cfg = four_carriers(case, sizes)
    base_setup(case, cfg, al=True)
    table = slot_table(16)
    case.table(table)
    for et, margin in ((True, None), (False, None), (True, AL_MIX_MARGIN)):
        if not et:
            case.w("CTRL", value=case.ctrl_word(et=False))
        if margin is not None:
            case.w("CTRL", value=case.ctrl_word(et=True))
            case.w("MARGIN_THRESH", value=margin)
        mixed_slot_data(case, table, cfg, sizes, et=et)
        case.strobe()
        assert_mix(case, ("first", "second", "missed"))
        case.check()
    case.r("CNT_SLOT", 3)
    return case


def case_al_pbch():
    """PBCH jobs and shared PBCH and DCI jobs that escalate: found only by the second pass as
    PBCH or as DCI, and noise, beside ones that the first pass finds."""
    case = Case("al_pbch", 141)
    case.bus(aw=20, w=20, b=6, gap=10, apb=3)
    sizes = [40, 32, 24, 100]
    rntis = case.random_rntis()
    other = case.random_rntis()
    cfg = {1: (rntis, 0xFF, sizes, 64, 64), 2: (other, 0xFF, [40, 60, 24, 100], 128, 56)}
    base_setup(case, cfg, al=True)
    entries = []
    for n in range(7):
        entries.append(pbch_word(8 * n, 1, prio=n % 4))
        if n in (0, 1, 2, 5):
            entries.append(entry_word(8 * n, AL_CODE[8], 1, 0b0010, prio=(n + 2) % 4))
    entries.append(pbch_word(48, 2, prio=1))
    entries.append(entry_word(0, AL_CODE[4], 2, 0b0001))
    case.table(entries)

    for et in (True, False):
        if not et:
            case.w("CTRL", value=case.ctrl_word(et=False))
        data = {addr: case.noise() for addr in used_addrs(entries, cfg)}
        placed = {
            64: escalated_pbch(case, rntis, 0xFF, et=et, dci=True),
            72: escalated_dci(case, 32, rntis, 0xFF, 3, 8, et=et, pbch=True),
            88: escalated_pbch(case, rntis, 0xFF, et=et),
            96: case.pbch(),
            104: case.dci(32, rntis[6], 8),
            176: escalated_pbch(case, other, 0xFF, et=et),
            128: case.dci(40, other[1], 4),
        }
        for first, cces in placed.items():
            for i, llrs in enumerate(cces):
                data[first + i] = llrs
        case.deliver(data)
        case.strobe()
        assert_mix(case, ("first", "second", "missed"))
        assert_escalated_kinds(case, entries)
        case.check()
    return case


def assert_escalated_kinds(case, entries):
    """In a build with the adaptive list, the pending slots report an escalated PBCH match of a
    PBCH job, and an escalated PBCH match and an escalated RNTI match of jobs that a PBCH and a
    PDCCH entry share."""
    if not adaptive_built():
        return
    seen = set()
    for res in last_results(case):
        kinds = {}
        for rec in res.records:
            for job in rec.jobs:
                kinds.setdefault(job, set()).add((entries[rec.entry] >> 28) & 1)
        for desc in res.descs:
            if not (desc.beats[3] >> 27) & 1:
                continue
            shared = kinds.get(desc.job) == {0, 1}
            seen.add(("shared " if shared else "") + ("PBCH" if desc_kind(desc) else "RNTI"))
    missing = {"PBCH", "shared PBCH", "shared RNTI"} - seen
    assert not missing, f"case {case.name}: no escalated match of kind {', '.join(sorted(missing))}"


def case_al_switch():
    """CTRL.AL_ENABLE written while slots decode, early and in mid-slot. Each job must show the
    value it latched in its descriptors' al_enabled field and in its results (design review, A6)."""
    case = Case("al_switch", 142)
    case.bus(aw=10, w=10, b=4, gap=10, apb=2)
    sizes = [40, 60, 24, 100]
    cfg = four_carriers(case, sizes)
    base_setup(case, cfg, al=False)
    table = slot_table(16)
    switch_slots(case, table, lambda: mixed_slot_data(case, table, cfg, sizes), "CTRL", 0,
                 (case.ctrl_word(al=False), case.ctrl_word(al=True)), SWITCH_EARLY_DECODE, AL_SWITCH_MID,
                 classes=adaptive_built())
    return case


def case_al_margin_switch():
    """MARGIN_THRESH written while slots decode with the adaptive list on. A job takes its
    threshold with the job, so it either keeps its first-pass match or escalates and is judged
    on the second pass with the same value, and never ends with neither (design review, A6)."""
    case = Case("al_margin_switch", 143)
    case.bus(aw=10, w=10, b=4, gap=10, apb=2)
    sizes = [40, 60, 24, 100]
    cfg = four_carriers(case, sizes)
    base_setup(case, cfg, margin=MARGIN_SWITCH_HIGH, al=True)
    table = slot_table(16)

    def slot_data():
        for addr, llrs in slot_cces(case, table, cfg, sizes, every=1).items():
            case.cce(addr, llrs)
        case.sync()

    switch_slots(case, table, slot_data, "MARGIN_THRESH", 0, (MARGIN_SWITCH_HIGH, 0), SWITCH_EARLY_DECODE,
                 AL_MARGIN_SWITCH_MID)
    return case


def desc_key(beats):
    """A descriptor without its slot number, job number, cycles and et_enabled field."""
    b0, b1, b2, b3 = beats
    return (b0 & ~0xFFFF & ~(0x3F << 112), b1, b2, b3 & ~0xFFFF & ~(1 << 20))


def case_et_pair():
    """The same slot four times: with the adaptive list off and early termination on and off,
    then with the adaptive list on and early termination on and off. Off, every job that the
    metric stop did not end gives the same descriptors either way, as in release 1.1. On, that
    holds for every job in which no stop ended the first pass and the metric stop did not end
    the second (design review, A7). The model's results are checked for that here, and the
    testbench checks the design against them slot by slot."""
    case = Case("et_pair", 144)
    case.bus(aw=10, w=10, b=4, gap=10, apb=2)
    sizes = [40, 60, 24, 100]
    cfg = four_carriers(case, sizes)
    case.rings()
    for c, setting in cfg.items():
        case.carrier(c, *setting)
    # The A = 40 jobs meet a table that stops at once and the A = 24 jobs one that never stops
    tables = [list(t) for t in MSTOP_TABLES_RESET]
    tables[mstop_table_index(4, sizes[0] + 24, MSTOP_BOUNDS_RESET)] = ET_SWITCH_MSTOP
    tables[mstop_table_index(4, sizes[2] + 24, MSTOP_BOUNDS_RESET)] = MSTOP_TABLE_OFF
    case.start(et=True, al=False, mstop=tables)
    table = slot_table(16)
    case.table(table)

    data = {addr: case.noise() for addr in used_addrs(table, cfg)}
    for n, word in enumerate(table):
        first, c, mask = word & 0xFF, (word >> 12) & 3, (word >> 16) & 0xF
        a = sizes[mask.bit_length() - 1]
        rntis, valid, tx = cfg[c][0], cfg[c][1], n % 8
        if n % 4 == 0:
            cces = case.et_sensitive_dci(a, rntis, valid, tx, 4, ET_SWITCH_MSTOP)
        elif n % 4 == 1:
            cces = case.dci(a, rntis[tx], 4)
        elif n % 4 == 2:
            cces = escalated_dci(case, a, rntis, valid, tx, 4, et=False)
        else:
            continue
        for i, llrs in enumerate(cces):
            data[cfg[c][3] + first + i] = llrs

    results = []
    for al, et in ((False, True), (False, False), (True, True), (True, False)):
        case.w("CTRL", value=case.ctrl_word(et=et, al=al))
        case.deliver(data)
        case.strobe()
        results.append(last_results(case)[0])
        case.check()

    # the invariant on the model's own results
    for on, off in ((results[0], results[1]), (results[2], results[3])):
        compared = 0
        for job_on, job_off in zip(on.jobs, off.jobs):
            r = job_on.result
            if r.metric_stopped or (r.al_enabled and r.first_stopped):
                continue
            assert [desc_key(b) for b in job_on.descs] == [desc_key(b) for b in job_off.descs], \
                f"job {job_on.index}: descriptors differ with early termination on and off"
            compared += 1
        assert compared >= 4, "too few jobs to compare with early termination on and off"
    return case


def case_gate_static():
    """GATE_THRESH written while the block is enabled, while a slot decodes and while it is
    disabled with work in flight, all refused with PSLVERR and no change, and then while it is
    idle, after which each job escalates by its own table's entry."""
    case = Case("gate_static", 145)
    case.bus(aw=10, w=10, b=4, gap=10, apb=2)
    sizes = [40, 60, 24, 100]
    cfg = four_carriers(case, sizes)
    base_setup(case, cfg, al=True)
    table = slot_table(16) + [entry_word(16 * q, AL_CODE[8], c, 1 << ((c + q) % 4), prio=q % 4)
                              for c in range(NUM_CARRIERS) for q in range(2, 4)]
    case.table(table)
    used = sorted({mstop_table_index(1 << ((word >> 8) & 7), sizes[((word >> 16) & 0xF).bit_length() - 1] + 24,
                                     MSTOP_BOUNDS_RESET) for word in table})
    assert len(used) >= 4
    new_gate = list(GATE_ENTRIES_RESET)
    for n, t in enumerate(used):
        new_gate[t] = (0, GATE_MIDDLE, GATE_ENTRIES_RESET[t])[n % 3]

    def slot_data():
        data = {addr: case.noise() for addr in used_addrs(table, cfg)}
        for n, word in enumerate(table):
            first, al, c, mask = word & 0xFF, 1 << ((word >> 8) & 7), (word >> 12) & 3, (word >> 16) & 0xF
            if n % 2:
                continue
            a = sizes[mask.bit_length() - 1]
            for i, llrs in enumerate(escalated_dci(case, a, cfg[c][0], cfg[c][1], n % 8, al)):
                data[cfg[c][3] + first + i] = llrs
        case.deliver(data)

    # enabled with nothing to do, then while a slot decodes
    case.r("STATUS", 0, mask=STATUS_CFG_IDLE)
    case.w("GATE_THRESH", used[0], value=new_gate[used[0]])
    case.w("GATE_THRESH", used[1], value=new_gate[used[1]], strobe=0b0001)
    case.r("GATE_THRESH", case.model.static_value("GATE_THRESH", used[0]), used[0])
    slot_data()
    case.strobe()
    offset = SWITCH_EARLY_DECODE
    for t in used:
        case.timed_write("GATE_THRESH", t, new_gate[t], offset)
        offset += 150
    case.check()

    # disabled while a slot decodes: still refused until the block is idle
    slot_data()
    case.strobe()
    case.w("CTRL", value=case.ctrl_word(enable=False))
    case.w("GATE_THRESH", used[2], value=new_gate[used[2]])
    case.r("STATUS", 0, mask=STATUS_CFG_IDLE)
    case.check()
    for t in used:
        case.r("GATE_THRESH", case.model.static_value("GATE_THRESH", t), t)

    # idle: the new entries, some through byte lanes, with bits above the field set
    case.wait_idle()
    for n, t in enumerate(used):
        if n % 2:
            case.w("GATE_THRESH", t, value=new_gate[t] | 0xFFFF_F000, strobe=0b0001)
            case.w("GATE_THRESH", t, value=new_gate[t] | 0xFFFF_F000, strobe=0b0010)
        else:
            case.w("GATE_THRESH", t, value=new_gate[t] | 0xFFFF_F000)
    for t in used:
        case.r("GATE_THRESH", case.model.static_value("GATE_THRESH", t), t)
    case.w("CTRL", value=case.ctrl_word(enable=True))
    slot_data()
    case.strobe()
    if adaptive_built():
        held = [job for job in last_results(case)[0].jobs if not job.result.escalated]
        assert held, "no job that the new gate entries keep from escalating"
    case.check()
    return case


def al_throughput_slot(case, et=False):
    """Configuration and table of the throughput slots of the adaptive list: K = 164 and 163 at
    AL8 on every carrier, eight entries a carrier."""
    case.bus()
    sizes = [140, 139, 140, 139]
    cfg = {c: (case.random_rntis(), 0xFF, list(sizes), 64 * c, 64) for c in range(NUM_CARRIERS)}
    base_setup(case, cfg, et=et, al=True)
    entries = [entry_word(8 * n, AL_CODE[8], c, 0b0011, prio=(n + c) % 4) for c in range(NUM_CARRIERS)
               for n in range(8)]
    case.table(entries)
    return sizes, cfg, entries


def al_noise_slot(name, seed, et):
    """64 decodes at N = 512 with K = 164 and 163 at AL8 on noise alone, so that every job runs
    both passes. The slot must end within 41,600 cycles."""
    case = Case(name, seed)
    al_throughput_slot(case, et)
    case.fill(range(256))
    case.strobe()
    jobs = last_results(case)[0].jobs
    assert len(jobs) == 64
    if adaptive_built():
        assert all(job.result.escalated for job in jobs), "a job of the throughput slot did not escalate"
    case.check(measure=True)
    return case


def al_found_slot(name, seed, et):
    """The noise slot with a weak DCI at A = 140 on every CCE set, which only the second pass
    finds. Every job escalates and half of them report a match, so the slot must end within
    41,600 cycles and every descriptor's cycles field must stay within the limit of its passes."""
    case = Case(name, seed)
    sizes, cfg, entries = al_throughput_slot(case, et)
    data = {addr: case.noise() for addr in range(256)}
    for n, word in enumerate(entries):
        first, c = word & 0xFF, (word >> 12) & 3
        for i, llrs in enumerate(escalated_dci(case, sizes[0], cfg[c][0], cfg[c][1], n % 8, 8, et=et)):
            data[cfg[c][3] + first + i] = llrs
    case.deliver(data)
    case.strobe()
    jobs = last_results(case)[0].jobs
    assert len(jobs) == 64
    assert sum(1 for job in jobs if job.descs) == len(entries), "a weak DCI of the slot is not found"
    if adaptive_built():
        assert all(job.result.escalated for job in jobs), "a job of the slot did not escalate"
    case.check(measure=True)
    return case


def case_al_throughput():
    return al_noise_slot("al_throughput", 146, et=False)


def case_al_found_throughput():
    return al_found_slot("al_found_throughput", 148, et=False)


# Early termination on as well, so the list passes of the short pass wait for the CRC
def case_al_et_throughput():
    return al_noise_slot("al_et_throughput", 164, et=True)


def case_al_et_found_throughput():
    return al_found_slot("al_et_found_throughput", 165, et=True)


# Idle cycles after the turn before al_strobe sends the next slot's data and then cuts the slot or
# resets the block. Both land about 2,500 cycles into a slot of about 6,000, placed from one run of
# the default build, where both engines should be inside an escalated job. The ports cannot show
# which pass each engine is in.
AL_STROBE_IDLE = 2000
# Above the first-pass margin of every clean DCI of al_strobe (at most 254, at A = 24)
AL_STROBE_MARGIN = 0x180


def refused_dci(case, a, rntis, valid, tx, al, margin, et=True):
    """CCEs of a DCI that the first pass finds with a margin below margin, so that it escalates."""
    for _ in range(WEAK_TRIES):
        cces = case.dci(a, rntis[tx], al)
        res = job_passes(case, cces, a, al, rntis, valid, et=et, margin=margin)
        if res.escalated and res.passes[0].matches:
            return cces
    raise RuntimeError(f"no DCI with A = {a}, AL{al} whose first-pass match a threshold of {margin} refuses")


def case_al_strobe():
    """Slots in which every job escalates, cut by a strobe while the engines decode, then a reset
    in mid-slot with the adaptive list on. A job cut in either pass is dropped with nothing
    reported, CNT_ESCALATED of the cut slot equals its completed jobs, and an empty slot after
    the next one latches 0. A job whose first-pass match MARGIN_THRESH refuses escalates like
    any other. After the reset AL_ENABLE and every GATE_THRESH read their reset values, and the
    next slot runs one pass with a list of 8."""
    case = Case("al_strobe", 147)
    case.bus(aw=20, w=20, b=6, gap=10, apb=3)
    sizes = [40, 60, 24, 100]
    cfg = four_carriers(case, sizes)
    table = slot_table(16)

    # an entry off its reset value in a table that no job uses, for the reset to restore
    used = {mstop_table_index(4, a + 24, MSTOP_BOUNDS_RESET) for a in sizes}
    gate = list(GATE_ENTRIES_RESET)
    gate[min(set(range(MSTOP_TABLE_COUNT)) - used)] = GATE_MIDDLE
    case.rings()
    for c, setting in cfg.items():
        case.carrier(c, *setting)
    case.start(et=True, al=True, gate=gate)
    case.table(table)

    def slot_data(et, margin=0):
        data = {addr: case.noise() for addr in used_addrs(table, cfg)}
        for n, word in enumerate(table):
            if n % 2:
                continue
            first, c, mask = word & 0xFF, (word >> 12) & 3, (word >> 16) & 0xF
            a = sizes[mask.bit_length() - 1]
            rntis, valid, tx = cfg[c][0], cfg[c][1], n % 8
            if margin:
                cces = refused_dci(case, a, rntis, valid, tx, 4, margin, et=et)
            else:
                cces = escalated_dci(case, a, rntis, valid, tx, 4, et=et)
            for i, llrs in enumerate(cces):
                data[cfg[c][3] + first + i] = llrs
        case.deliver(data)

    def escalating(want):
        if not adaptive_built():
            return
        for res in last_results(case):
            jobs = [job for job in res.jobs if job.result is not None]
            assert jobs and all(job.result.escalated == want for job in jobs), \
                f"case {case.name}: slot {res.number} has a job with escalated != {want}"

    # weak DCIs that only the second pass finds, then clean ones whose matches the threshold refuses
    for et, margin in ((True, 0), (False, AL_STROBE_MARGIN)):
        if not et:
            case.w("CTRL", value=case.ctrl_word(et=False))
            case.w("MARGIN_THRESH", value=margin)
        slot_data(et, margin)
        case.strobe()
        cut = case.model.slot_count
        case.idle(AL_STROBE_IDLE)
        slot_data(et, margin)
        case.strobe("cut")
        escalating(True)
        case.cnt_wait(cut)
        case.check()

        # an empty slot latches zeros over the escalated count of the slot before
        case.table([])
        case.strobe()
        case.check()
        case.table(table)

    # reset in mid-slot
    case.w("CTRL", value=case.ctrl_word(et=True))
    case.w("MARGIN_THRESH", value=0)
    slot_data(True)
    case.strobe()
    case.idle(AL_STROBE_IDLE)
    case.reset(cfg[0][3], case.noise())
    for reg, value in (("CTRL", case.model.ctrl_value()), ("MARGIN_THRESH", 0), ("SLOT_COUNT", 0), ("CNT_SLOT", 0),
                       ("CNT_ESCALATED", 0)):
        case.r(reg, value)
    for t in range(MSTOP_TABLE_COUNT):
        case.r("GATE_THRESH", case.model.static_value("GATE_THRESH", t), t)
    base_setup(case, cfg)
    case.table(table)
    slot_data(True)
    case.strobe()
    escalating(False)
    case.check()
    return case


# ----------------------------------------------------------------------------
# Pre-screen
# ----------------------------------------------------------------------------

# Carrier sizes of one payload class each at the reset boundaries (K = 48, 64, 84 and 164)
SCREEN_SIZES = [24, 40, 60, 140]
# Entry layout of a screen slot on each carrier: (AL, first CCE), one entry a level with two
# sizes, then one more a level up to AL8 with one size. The AL2, AL4 and AL16 sets of the first
# entries cross a row of 16 energies in the store.
SCREEN_LAYOUT = [(1, 0), (2, 15), (4, 30), (8, 36), (16, 44)]
SCREEN_EXTRA = [(1, 1), (2, 2), (4, 4), (8, 20)]
# What the CCEs of an entry hold: the two-size entries lie between the thresholds of their
# sizes or one below the higher, so each is screened on one size and decoded on the other, and
# the one-size entries run through the other kinds
SCREEN_MIXED_KINDS = ("between", "below")
SCREEN_EXTRA_KINDS = ("equal", "dci", "quiet", "noise")
# Written thresholds that rise with the payload class, as the fitted ones do
SCREEN_WRITTEN = [200 + 60 * (t % 4) + 10 * (t // 4) for t in range(MSTOP_TABLE_COUNT)]
# Cycles after the turn of the mid-slot enable writes: just past the latest swap, where the walk
# of a 36-entry slot should still run, and well inside its decodes
SCREEN_SWITCH_MID = (20, 200)
# Strobes after the turn that cut the walk of a 64-entry slot (about 128 requests) in its
# first half, near its end, and in the bucket pass or the first dispatch
SCREEN_STROBE_AT = (40, 110, 160, 400)


def screen_mask(c, n):
    """Two size positions of each entry, of two payload classes. AL1 takes no A = 140."""
    if n == 0:
        return (1 << (c % 3)) | (1 << ((c + 1) % 3))
    return (1 << ((c + n) % 4)) | (1 << ((c + n + 1) % 4))


def screen_table():
    mixed = [entry_word(first, AL_CODE[al], c, screen_mask(c, n), prio=(c + n) % 4)
             for c in range(NUM_CARRIERS) for n, (al, first) in enumerate(SCREEN_LAYOUT)]
    extra = [entry_word(first, AL_CODE[al], c, 1 << ((c + n) % 3), prio=(c + n + 1) % 4)
             for c in range(NUM_CARRIERS) for n, (al, first) in enumerate(SCREEN_EXTRA)]
    return mixed + extra


def screen_kind(n):
    """Kind of entry n of screen_table."""
    mixed = NUM_CARRIERS * len(SCREEN_LAYOUT)
    if n < mixed:
        return SCREEN_MIXED_KINDS[(n + n // len(SCREEN_LAYOUT)) % 2]
    n -= mixed
    return SCREEN_EXTRA_KINDS[(n // len(SCREEN_EXTRA) + n % len(SCREEN_EXTRA)) % len(SCREEN_EXTRA_KINDS)]


def crafted_cce(rng, energy):
    """108 soft bits whose magnitudes add up to energy, with some at 31 and some of those
    written as -32, which counts as 31."""
    assert 0 <= energy <= 108 * 31
    mags = np.full(108, energy // 108)
    mags[:energy % 108] += 1
    for _ in range(400):
        i, j = rng.integers(0, 108, 2)
        step = int(rng.integers(1, 6))
        if i != j and mags[i] >= step and mags[j] + step <= 31:
            mags[i] -= step
            mags[j] += step
    for _ in range(4):
        i = int(rng.integers(0, 108))
        spare = [j for j in range(108) if j != i and mags[j] > 0]
        while mags[i] < 31 and spare:
            j = spare.pop()
            step = min(31 - mags[i], mags[j])
            mags[i] += step
            mags[j] -= step
    signs = np.where(rng.random(108) < 0.5, -1, 1)
    llrs = [int(m * s) for m, s in zip(mags, signs)]
    llrs = [-32 if v == -31 and rng.random() < 0.5 else v for v in llrs]
    rng.shuffle(llrs)
    assert cce_energy(llrs) == energy
    return llrs


def crafted_set(rng, energy, al):
    """The CCEs of a set whose energies add up to energy, in unequal parts."""
    weights = rng.random(al) + 0.5
    parts = [int(energy * w / weights.sum()) for w in weights]
    parts[0] += energy - sum(parts)
    return [crafted_cce(rng, part) for part in parts]


def quiet_cce(case):
    """An empty CCE that the demodulator left near zero: magnitudes of 0 to 2."""
    return [int(v) for v in case.rng.integers(-2, 3, 108)]


def entry_classes(word, sizes):
    al = 1 << ((word >> 8) & 7)
    mask = (word >> 16) & 0xF
    ks = [sizes[p] + 24 for p in range(4) if (mask >> p) & 1]
    return al, ks


def screen_slot_data(case, table, cfg, sizes, thresholds):
    """Soft bits of a screen slot, entry n holding screen_kind(n) against the limits T x AL of its
    sizes: between the lower and the higher limit, one below the higher, exactly the higher
    (screened on neither size), a DCI of its smallest size, quiet (screened wherever T is
    above about 130) or noise."""
    data = {addr: case.noise() for addr in used_addrs(table, cfg)}
    for n, word in enumerate(table):
        first, c = word & 0xFF, (word >> 12) & 3
        al, ks = entry_classes(word, sizes)
        limits = sorted(thresholds[4 * AL_CODE[al] + mstop_code_class(k, case.model.bounds)] * al for k in ks)
        kind = screen_kind(n)
        if kind == "between":
            assert limits[-1] - limits[0] >= 2
            cces = crafted_set(case.rng, (limits[0] + limits[-1]) // 2, al)
        elif kind == "below":
            cces = crafted_set(case.rng, limits[-1] - 1, al)
        elif kind == "equal":
            cces = crafted_set(case.rng, limits[-1], al)
        elif kind == "dci":
            a = min(sizes[p] for p in range(4) if (word >> (16 + p)) & 1)
            cces = case.dci(a, cfg[c][0][n % 8], al)
        elif kind == "quiet":
            cces = [quiet_cce(case) for _ in range(al)]
        else:
            continue
        for i, llrs in enumerate(cces):
            data[cfg[c][3] + first + i] = llrs
    case.deliver(data)


def screened_jobs(case):
    """(jobs screened, jobs decoded) of the slots that the next check closes, by (carrier, AL)."""
    screened, decoded = set(), set()
    for res in last_results(case):
        for job in res.jobs:
            if job.result is None:
                continue
            (screened if job.result.screened else decoded).add((job.carrier, job.al))
    return screened, decoded


def assert_screen_mix(case, levels=range(5)):
    """Every carrier and level of the pending slots has a screened and a decoded job."""
    screened, decoded = screened_jobs(case)
    want = {(c, al) for c in range(NUM_CARRIERS) for al in levels}
    assert want <= screened, f"case {case.name}: no screened job at {sorted(want - screened)}"
    assert want <= decoded, f"case {case.name}: no decoded job at {sorted(want - decoded)}"


def screen_setup(case, thresholds, screen=True, al=None, et=True):
    """Carriers with a class per size and the screen on, with thresholds written while idle."""
    cfg = four_carriers(case, SCREEN_SIZES)
    base_setup(case, cfg, screen=screen, screen_thresh=thresholds, al=al, et=et)
    return cfg


def screen_tables_used(table):
    """Threshold entries of the jobs of a table of SCREEN_SIZES carriers. No AL1 job reaches class 3."""
    return sorted({4 * ((word >> 8) & 7) + mstop_code_class(k, MSTOP_BOUNDS_RESET)
                   for word in table for k in entry_classes(word, SCREEN_SIZES)[1]})


class ScreenResetUnset(RuntimeError):
    """A case at the reset screen thresholds meets an entry that is still 0."""


def require_reset_thresholds(tables):
    missing = [t for t in tables if SCREEN_THRESH_RESET[t] == 0]
    if missing:
        raise ScreenResetUnset(f"the reset screen thresholds of tables {missing} are 0, so nothing is screened at "
                               "reset")


def case_screen_mix():
    """Screened and decoded jobs on every carrier and level at the reset thresholds, with some
    entries screened on one size and decoded on the other."""
    case = Case("screen_mix", 150)
    case.bus(aw=20, w=20, b=6, gap=10, apb=3)
    table = screen_table()
    require_reset_thresholds(screen_tables_used(table))
    cfg = screen_setup(case, None)
    case.table(table)
    for t in range(MSTOP_TABLE_COUNT):
        case.r("SCREEN_THRESH", SCREEN_THRESH_RESET[t], t)
    for et in (True, False):
        if not et:
            case.w("CTRL", value=case.ctrl_word(et=False, screen=True))
        screen_slot_data(case, table, cfg, SCREEN_SIZES, SCREEN_THRESH_RESET)
        case.strobe()
        assert_screen_mix(case)
        case.check(measure=True)
    return case


def case_screen_pbch_empty():
    """A PBCH region that the demodulator left empty (every soft bit 0) with the screen on at
    reset: the job is screened, so the all-zero block no longer passes as a PBCH match."""
    case = Case("screen_pbch_empty", 151)
    case.bus(aw=10, w=10, b=4, gap=10, apb=2)
    cfg = pbch_carriers(case)
    pbch_table = mstop_table_index(8, PBCH_A + 24, MSTOP_BOUNDS_RESET)
    require_reset_thresholds([pbch_table])
    base_setup(case, cfg, screen=True)
    table = [pbch_word(48, c, prio=c % 2) for c in range(NUM_CARRIERS)] + [entry_word(0, AL_CODE[4], 1, 0b0001)]
    case.table(table)
    data = {addr: case.noise() for addr in used_addrs(table, cfg)}
    for c in (0, 2):
        for i in range(8):
            data[cfg[c][3] + 48 + i] = [0] * 108
    for i, llrs in enumerate(case.pbch()):
        data[cfg[1][3] + 48 + i] = llrs
    case.deliver(data)
    case.strobe()
    screened, decoded = screened_jobs(case)
    assert {(0, 3), (2, 3)} <= screened and (1, 3) in decoded
    case.check()
    return case


def case_screen_enable_switch():
    """CTRL.SCREEN_ENABLE written while a slot decodes, on and then off. The enable is taken at
    the turn, so each write acts from the next slot on."""
    case = Case("screen_enable_switch", 152)
    case.bus(aw=10, w=10, b=4, gap=10, apb=2)
    table = screen_table()
    cfg = screen_setup(case, SCREEN_WRITTEN, screen=False)
    case.table(table)
    for screen, offset in ((True, SCREEN_SWITCH_MID[0]), (False, SCREEN_SWITCH_MID[1]),
                           (True, SCREEN_SWITCH_MID[1]), (False, SCREEN_SWITCH_MID[0])):
        before = case.model.screen_enable
        screen_slot_data(case, table, cfg, SCREEN_SIZES, SCREEN_WRITTEN)
        case.strobe()
        case.timed_write("CTRL", 0, case.ctrl_word(screen=screen), offset)
        screened, decoded = screened_jobs(case)
        assert bool(screened) == before and decoded
        case.check()
    # the slot after the last write runs with the screen off
    screen_slot_data(case, table, cfg, SCREEN_SIZES, SCREEN_WRITTEN)
    case.strobe()
    assert not screened_jobs(case)[0]
    case.check()
    case.r("CTRL", case.model.ctrl_value())
    return case


def case_screen_static():
    """SCREEN_THRESH written while the block is enabled, while a slot decodes and while it is
    disabled with work in flight, all refused with PSLVERR and no change, and then while it is
    idle. The next slot screens by the new entries on every carrier and level."""
    case = Case("screen_static", 153)
    case.bus(aw=10, w=10, b=4, gap=10, apb=2)
    table = screen_table()
    cfg = screen_setup(case, None)
    case.table(table)
    used = screen_tables_used(table)
    assert len(used) == MSTOP_TABLE_COUNT - 1

    def slot_data():
        screen_slot_data(case, table, cfg, SCREEN_SIZES, SCREEN_WRITTEN)

    # enabled with nothing to do, then while a slot decodes
    case.r("STATUS", 0, mask=STATUS_CFG_IDLE)
    case.w("SCREEN_THRESH", used[0], value=SCREEN_WRITTEN[used[0]])
    case.w("SCREEN_THRESH", used[1], value=SCREEN_WRITTEN[used[1]], strobe=0b0001)
    case.r("SCREEN_THRESH", case.model.static_value("SCREEN_THRESH", used[0]), used[0])
    slot_data()
    case.strobe()
    for n, t in enumerate(used[::4]):
        case.timed_write("SCREEN_THRESH", t, SCREEN_WRITTEN[t], SWITCH_EARLY_DECODE + 150 * n)
    case.check()

    # disabled while a slot decodes: still refused until the block is idle
    slot_data()
    case.strobe()
    case.w("CTRL", value=case.ctrl_word(enable=False, screen=True))
    case.w("SCREEN_THRESH", used[2], value=SCREEN_WRITTEN[used[2]])
    case.r("STATUS", 0, mask=STATUS_CFG_IDLE)
    case.check()
    for t in range(MSTOP_TABLE_COUNT):
        case.r("SCREEN_THRESH", case.model.static_value("SCREEN_THRESH", t), t)

    # idle: the new entries, some through byte lanes, with bits above the field set
    case.wait_idle()
    for n, t in enumerate(used):
        if n % 2:
            case.w("SCREEN_THRESH", t, value=SCREEN_WRITTEN[t] | 0xFFFF_F000, strobe=0b0001)
            case.w("SCREEN_THRESH", t, value=SCREEN_WRITTEN[t] | 0xFFFF_F000, strobe=0b0010)
        else:
            case.w("SCREEN_THRESH", t, value=SCREEN_WRITTEN[t] | 0xFFFF_F000)
    for t in range(MSTOP_TABLE_COUNT):
        case.r("SCREEN_THRESH", case.model.static_value("SCREEN_THRESH", t), t)
    case.w("CTRL", value=case.ctrl_word(enable=True, screen=True))
    slot_data()
    case.strobe()
    assert_screen_mix(case)
    case.check(measure=True)
    return case


def case_screen_shared():
    """Entries that meet on a screened job (design review, E1): an empty AL4 set named with four
    sizes by entry 0 and with size 0 alone by entry 5, and an empty PBCH region that a PBCH entry
    and an A = 32 AL8 DCI entry share. The screen only marks the job, which retires in the bucket
    pass, so each entry gets its record and the slot ends."""
    case = Case("screen_shared", 154)
    case.bus(aw=10, w=10, b=4, gap=10, apb=2)
    cfg = four_carriers(case, SCREEN_SIZES)
    cfg[1] = (cfg[1][0], cfg[1][1], [40, 32, 24, 100], cfg[1][3], cfg[1][4])
    base_setup(case, cfg, screen=True, screen_thresh=SCREEN_WRITTEN)
    table = [
        entry_word(0, AL_CODE[4], 0, 0b1111, prio=2),
        entry_word(4, AL_CODE[4], 0, 0b0011),
        pbch_word(16, 1, prio=1),
        entry_word(8, AL_CODE[8], 0, 0b0101, prio=3),
        entry_word(16, AL_CODE[8], 1, 0b0010, prio=3),
        entry_word(0, AL_CODE[4], 0, 0b0001),
        pbch_word(24, 1),
        entry_word(24, AL_CODE[8], 1, 0b0010, prio=2),
        entry_word(16, AL_CODE[8], 1, 0b0110),
        entry_word(0, AL_CODE[4], 0, 0b1010, prio=1),
    ]
    case.table(table)
    rntis = cfg[0][0]
    data = {addr: case.noise() for addr in used_addrs(table, cfg)}
    for i in range(4):
        data[cfg[0][3] + i] = quiet_cce(case)
    for i, llrs in enumerate(case.dci(40, rntis[3], 4)):
        data[cfg[0][3] + 4 + i] = llrs
    for i in range(8):
        data[cfg[1][3] + 16 + i] = [0] * 108
    for i, llrs in enumerate(case.pbch()):
        data[cfg[1][3] + 24 + i] = llrs
    case.deliver(data)
    case.strobe()

    # the four jobs of entry 0's set and the jobs of the empty PBCH region are screened, and the
    # PBCH and the A = 32 DCI entries share one job
    (res,) = last_results(case)
    screened = [job for job in res.jobs if job.result.screened]
    assert {(job.carrier, job.first_cce, job.al) for job in screened} == {(0, 0, AL_CODE[4]), (1, 16, AL_CODE[8])}
    assert len([job for job in screened if job.carrier == 0]) == 4
    assert len([job for job in res.jobs if (job.carrier, job.first_cce, job.a) == (1, 16, 32)]) == 1
    case.check()

    # the same slot with the screen off decodes every job, the empty PBCH as the all-zero block
    case.w("CTRL", value=case.ctrl_word(screen=False))
    case.deliver(data)
    case.strobe()
    assert not screened_jobs(case)[0]
    case.check()
    return case


def screen_strobe_table():
    """32 AL4 sets with two sizes each, the 64 jobs of a slot, then 32 entries that name them
    again with one size in the reverse order."""
    first = [entry_word(4 * (n // NUM_CARRIERS), AL_CODE[4], n % NUM_CARRIERS, screen_mask(n % 4, 1 + n // 8 % 4),
                        prio=n % 4) for n in range(32)]
    again = [(word & ~(0xF << 16)) | (1 << (16 + ((word >> 16) & 0xF).bit_length() - 1)) for word in first[::-1]]
    return first + again


def screen_strobe_slot(case, table, cfg):
    """Soft bits of a screen_strobe slot: of every four AL4 sets of the first half of the table,
    two quiet, one noise and one DCI."""
    data = {addr: case.noise() for addr in used_addrs(table, cfg)}
    for n, word in enumerate(table[:32]):
        first, c = word & 0xFF, (word >> 12) & 3
        if n % 4 == 1:
            continue
        a = min(SCREEN_SIZES[p] for p in range(4) if (word >> (16 + p)) & 1)
        cces = case.dci(a, cfg[c][0][n % 8], 4) if n % 4 == 3 else [quiet_cce(case) for _ in range(4)]
        for i, llrs in enumerate(cces):
            data[cfg[c][3] + first + i] = llrs
    case.deliver(data)


def case_screen_strobe():
    """A strobe while a 64-entry slot with screened jobs is walked, screened or in its first
    dispatches (design review, E6). Drop mode drops every job not yet retired once, each entry
    still gets one record, and a job is never both screened and dropped."""
    case = Case("screen_strobe", 155)
    case.bus(aw=10, w=10, b=4, gap=0, apb=1)
    cfg = screen_setup(case, SCREEN_WRITTEN)
    table = screen_strobe_table()
    case.table(table)

    for offset in SCREEN_STROBE_AT:
        screen_strobe_slot(case, table, cfg)
        case.strobe()
        cut = case.model.slot_count
        screened, decoded = screened_jobs(case)
        assert screened and decoded
        case.idle(offset)
        case.strobe("cut")
        case.cnt_wait(cut)
        case.check()
    return case


def case_screen_equal_metrics():
    """All-zero candidates, whose decodes have every path metric equal (design review, E7).
    With the screen off they reach an engine, the PBCH as the all-zero block with margin 0 and
    the DCIs undetected. With it on they are screened, and with every threshold at 0 they reach
    an engine again."""
    case = Case("screen_equal_metrics", 156)
    case.bus(aw=10, w=10, b=4, gap=10, apb=2)
    cfg = pbch_carriers(case)
    base_setup(case, cfg, screen=False, screen_thresh=SCREEN_WRITTEN)
    table = [pbch_word(48, c, prio=c % 4) for c in range(NUM_CARRIERS)]
    table += [entry_word(0, AL_CODE[4], c, 0b0101) for c in range(NUM_CARRIERS)]
    table += [entry_word(8, AL_CODE[8], c, 0b1010, prio=1) for c in (0, 3)]
    table += [entry_word(16, AL_CODE[1], 1, 0b0001), entry_word(24, AL_CODE[16], 2, 0b0010)]
    case.table(table)
    zeros = {addr: [0] * 108 for addr in used_addrs(table, cfg)}

    def slot(screen, thresholds):
        case.deliver(zeros)
        case.strobe()
        results = last_results(case)[0]
        screened = [job for job in results.jobs if job.result.screened]
        assert len(screened) == (len(results.jobs) if screen and any(thresholds) else 0)
        if not screened:
            pbch = [(rec.alts[0][2] >> 24) & 3 for rec in results.records[:NUM_CARRIERS]]
            assert pbch == [OUT_DETECTED] * NUM_CARRIERS, "an all-zero PBCH region that is not the all-zero block"
        case.check()

    slot(False, SCREEN_WRITTEN)
    case.w("CTRL", value=case.ctrl_word(screen=True))
    slot(True, SCREEN_WRITTEN)
    case.w("CTRL", value=case.ctrl_word(enable=False, screen=True))
    case.wait_idle()
    case.tables(screen=[0] * MSTOP_TABLE_COUNT)
    case.w("CTRL", value=case.ctrl_word(enable=True, screen=True))
    slot(True, [0] * MSTOP_TABLE_COUNT)
    return case


# Es/N0 of the occupied candidates, from clean to well below the 1% points
OCCUPIED_ESN0 = (10.0, 2.0, -2.0, -5.0)


def case_screen_occupied():
    """Occupied candidates: valid codewords for an RNTI that the carrier does not monitor, as
    another handset's PDCCH. They carry energy, so the screen lets them through, and they end
    early or undetected with no false alarm. A DCI of our own sits beside them, and a
    MARGIN_THRESH above its margin refuses it in the last slot."""
    case = Case("screen_occupied", 157)
    case.bus(aw=10, w=10, b=4, gap=10, apb=2)
    cfg = screen_setup(case, SCREEN_WRITTEN)
    table = [entry_word(4 * (n // NUM_CARRIERS), AL_CODE[(2, 4, 8)[n % 3]], n % NUM_CARRIERS,
                        1 << (n % 3), prio=n % 4) for n in range(24)]
    table = [word for word in table if (word & 0xFF) + (1 << ((word >> 8) & 7)) <= 64]
    case.table(table)
    own = {0, 5}

    def slot_data():
        data = {}
        for n, word in enumerate(table):
            first, al, c = word & 0xFF, 1 << ((word >> 8) & 7), (word >> 12) & 3
            a = SCREEN_SIZES[((word >> 16) & 0xF).bit_length() - 1]
            rntis = cfg[c][0]
            if n in own:
                cces = case.dci(a, rntis[n % 8], al)
            else:
                foreign = int(case.rng.integers(1, 0x10000))
                while foreign in rntis:
                    foreign = int(case.rng.integers(1, 0x10000))
                cces = case.dci(a, foreign, al, OCCUPIED_ESN0[n % len(OCCUPIED_ESN0)])
            for i, llrs in enumerate(cces):
                data.setdefault(cfg[c][3] + first + i, llrs)
        case.deliver(data)

    def judge(want_early):
        (res,) = last_results(case)
        assert not any(job.result.screened for job in res.jobs), "an occupied candidate was screened"
        mine = {job.index for job in res.jobs if job.entry in own}
        assert all(desc.job in mine for desc in res.descs), "a false alarm on an occupied candidate"
        early = sum(((rec.alts[0][2] >> 24) & 3) == OUT_EARLY for rec in res.records)
        assert bool(early) == want_early, f"{early} occupied entries ended early"
        return res

    for et in (True, False):
        case.w("CTRL", value=case.ctrl_word(et=et, screen=True))
        slot_data()
        case.strobe()
        judge(et and BUILD["early"])
        case.check()

    case.w("CTRL", value=case.ctrl_word(et=True, screen=True))
    case.w("MARGIN_THRESH", value=MSTOP_ENTRY_MAX)
    slot_data()
    case.strobe()
    assert not judge(BUILD["early"]).descs, "MARGIN_THRESH at 4095 refuses every match"
    case.check()
    return case


# Strobes of screen_strobe_walk: two that cut the walk of the 96 requests, which starts at T + 4
# at the earliest, and then one every other cycle across the end of the walk and the bucket pass
SCREEN_WALK_CUT_AT = (24, 60)
SCREEN_WALK_END_AT = tuple(range(96, 126, 2))
# Screen thresholds of screen_thresh_limits by payload class, the same at every level: first the
# largest CCE energy, one above it, the largest entry and 0, then 1, 1, 2 and the largest entry
SCREEN_LIMITS_HIGH = (108 * 31, 108 * 31 + 1, 0xFFF, 0)
SCREEN_LIMITS_LOW = (1, 1, 2, 0xFFF)


def case_screen_strobe_walk():
    """Strobes that cut a 64-entry slot with screened jobs while it is walked, where every job
    that the walk created is dropped and none is screened, and then strobes every other cycle
    across the end of the walk, the last verdicts and the bucket pass (design review, E6)."""
    case = Case("screen_strobe_walk", 158)
    case.bus(aw=10, w=10, b=4, gap=0, apb=1)
    cfg = screen_setup(case, SCREEN_WRITTEN)
    table = screen_strobe_table()
    case.table(table)
    for offset in SCREEN_WALK_CUT_AT + SCREEN_WALK_END_AT:
        screen_strobe_slot(case, table, cfg)
        case.strobe()
        cut = case.model.slot_count
        screened, decoded = screened_jobs(case)
        assert screened and decoded
        case.idle(offset)
        case.strobe("cut")
        case.cnt_wait(cut)
        case.check(walk_cut=offset in SCREEN_WALK_CUT_AT)
    return case


def loud_dci(case, a, rnti, al):
    """The CCEs of a DCI with every soft bit at full scale, +31 for a 0 and -31 or -32 for a 1,
    so that each CCE holds 108 x 31."""
    bits = transmit_bits(random_payload(a, case.rng), rnti, a + 24, 108 * al)
    llrs = [31 if b == 0 else int(case.rng.choice((-31, -32))) for b in bits]
    return [llrs[108 * i:108 * (i + 1)] for i in range(al)]


def limits_table():
    """One entry a level on each carrier, carrier c selecting the size of class c, and on
    carrier 3 one more AL2 entry over the last two CCEs of the store. AL1 takes no A = 140."""
    table = [entry_word(first, AL_CODE[al], c, 1 << c, prio=(c + n) % 4)
             for c in range(NUM_CARRIERS) for n, (al, first) in enumerate(SCREEN_LAYOUT) if al > 1 or c < 3]
    return table + [entry_word(62, AL_CODE[2], 3, 1 << 3)]


def case_screen_thresh_limits():
    """Screen thresholds at the ends of their range against sets at the ends of the energy
    range. Full-scale DCIs hold exactly T x AL at T = 3348, so they are decoded, while T = 3349
    and the largest entry 4095 screen them at every level (4095 x 16 needs the full width of
    the limit). With T = 0 even all-zero sets are decoded. In the second slot T = 1 screens a
    set one unit short of AL and decodes one holding exactly AL, T = 2 leaves a full-scale AL16
    DCI (53,568, far above 2 x 16) decoded, and T = 4095 screens all-zero sets."""
    case = Case("screen_thresh_limits", 159)
    case.bus(aw=10, w=10, b=4, gap=10, apb=2)
    table = limits_table()

    def thresholds(by_class):
        return [by_class[t % 4] for t in range(MSTOP_TABLE_COUNT)]

    cfg = screen_setup(case, thresholds(SCREEN_LIMITS_HIGH))
    case.table(table)
    for t in range(MSTOP_TABLE_COUNT):
        case.r("SCREEN_THRESH", SCREEN_LIMITS_HIGH[t % 4], t)

    def slot_data(kinds):
        data = {}
        for n, word in enumerate(table):
            first, c = word & 0xFF, (word >> 12) & 3
            al = 1 << ((word >> 8) & 7)
            rntis = cfg[c][0]
            kind = kinds(c, al, first)
            if kind == "loud":
                cces = loud_dci(case, SCREEN_SIZES[c], rntis[n % 8], al)
            elif kind == "zero":
                cces = [[0] * 108 for _ in range(al)]
            else:
                cces = crafted_set(case.rng, al + kind, al)
            for i, llrs in enumerate(cces):
                data[cfg[c][3] + first + i] = llrs
        case.deliver(data)

    def judge(want):
        (res,) = last_results(case)
        for job in res.jobs:
            screened = job.result.screened
            assert screened == want(job.carrier, 1 << job.al, job.first_cce), \
                f"case {case.name}: carrier {job.carrier} AL{1 << job.al} at {job.first_cce} screened {screened}"
            if not screened and job.carrier in (0, 2):
                assert job.descs, f"case {case.name}: full-scale DCI on carrier {job.carrier} not found"

    # T = 3348, 3349, 4095 and 0 by class: full-scale DCIs everywhere but one all-zero AL2 set
    # of class 3
    slot_data(lambda c, al, first: "zero" if (c, al, first) == (3, 2, 15) else "loud")
    case.strobe()
    judge(lambda c, al, first: c in (1, 2))
    case.check()

    # T = 1, 1, 2 and 4095, half of them written with every bit set
    case.w("CTRL", value=case.ctrl_word(enable=False, screen=True))
    case.wait_idle()
    for t in range(MSTOP_TABLE_COUNT):
        value = SCREEN_LIMITS_LOW[t % 4]
        case.w("SCREEN_THRESH", t, value=0xFFFF_FFFF if value == 0xFFF and t % 8 == 3 else value)
    for t in range(MSTOP_TABLE_COUNT):
        case.r("SCREEN_THRESH", SCREEN_LIMITS_LOW[t % 4], t)
    case.w("CTRL", value=case.ctrl_word(enable=True, screen=True))
    kinds = {0: -1, 1: 0, 2: "loud"}
    slot_data(lambda c, al, first: kinds.get(c, "loud" if al == 16 else "zero"))
    case.strobe()
    judge(lambda c, al, first: c == 0 or c == 3)
    case.check()
    return case


def case_screen_enable_strobe():
    """CTRL.SCREEN_ENABLE written in the strobe cycle, on and then off. The turn samples the old
    value, so the slot of that turn keeps it and the next slot takes the new one."""
    case = Case("screen_enable_strobe", 160)
    case.bus(aw=10, w=10, b=4, gap=10, apb=2)
    table = screen_table()
    cfg = screen_setup(case, SCREEN_WRITTEN, screen=False)
    case.table(table)
    for write, want in ((True, False), (None, True), (False, True), (None, False)):
        screen_slot_data(case, table, cfg, SCREEN_SIZES, SCREEN_WRITTEN)
        if write is None:
            case.strobe()
        else:
            case.strobe_write("CTRL", 0, 0, case.ctrl_word(screen=write))
        screened, decoded = screened_jobs(case)
        assert bool(screened) == want and decoded
        case.check()
    case.r("CTRL", case.model.ctrl_value())
    return case


def case_write_before_strobe():
    """CTRL.SCREEN_ENABLE and COMMIT written in the cycle before the strobe, the last cycle whose
    write the turn takes. The slot of that turn screens as the new enable says and walks the
    table just committed."""
    case = Case("write_before_strobe", 171)
    case.bus(aw=10, w=10, b=4, gap=10, apb=2)
    table = screen_table()
    cfg = screen_setup(case, SCREEN_WRITTEN, screen=False)
    case.table(table)
    for write in (True, False, True):
        screen_slot_data(case, table, cfg, SCREEN_SIZES, SCREEN_WRITTEN)
        case.write_before_strobe("CTRL", 0, 0, case.ctrl_word(screen=write))
        screened, decoded = screened_jobs(case)
        assert bool(screened) == write and decoded
        case.check()

    # a shorter table committed in the cycle before the strobe
    short = table[:len(table) // 2]
    case.table(short, commit=False)
    screen_slot_data(case, short, cfg, SCREEN_SIZES, SCREEN_WRITTEN)
    case.write_before_strobe("COMMIT", 0, 0, 1)
    assert last_results(case)[0].count == len(short)
    case.check()
    case.r("COMMIT", case.model.read("COMMIT"))
    case.r("CTRL", case.model.ctrl_value())
    return case


def case_screen_store():
    """The energy of a CCE comes from the last packet for its address in the slot: a loud CCE
    sent again quiet is screened, a quiet one sent again loud is decoded, a good one followed by
    a broken packet leaves its entry missing a CCE, and a good packet after the broken one makes
    the CCE valid again. CCE 255 is the last CCE of an AL2 set and
    arrives with its TLAST in the strobe cycle, quiet in one slot and loud two slots later, so
    an energy written into the wrong half would leave the value of two slots back beside a set
    valid bit (design review, E5)."""
    case = Case("screen_store", 161)
    case.bus(aw=10, w=10, b=4, gap=10, apb=2)
    cfg = screen_setup(case, SCREEN_WRITTEN)
    pairs = [(0, 2), (1, 4), (1, 8), (2, 2), (2, 6), (3, 60)]
    table = [entry_word(first, AL_CODE[2], c, 0b0001, prio=n % 4) for n, (c, first) in enumerate(pairs)]
    table.append(entry_word(62, AL_CODE[2], 3, 0b0001))
    case.table(table)
    last = cfg[3][3] + 63
    assert last == 255

    def addr(n, i):
        c, first = pairs[n]
        return cfg[c][3] + first + i

    def slot(tail):
        """tail: None leaves CCE 255 out, otherwise it is quiet or loud with TLAST in the strobe cycle."""
        case.cce(addr(0, 0), quiet_cce(case))
        case.cce(addr(0, 1), quiet_cce(case))
        case.cce(addr(1, 0), case.noise())
        case.cce(addr(1, 1), quiet_cce(case))
        case.cce(addr(1, 0), quiet_cce(case))
        case.cce(addr(2, 0), quiet_cce(case))
        case.cce(addr(2, 1), quiet_cce(case))
        case.cce(addr(2, 0), case.noise())
        case.cce(addr(3, 0), case.noise())
        case.cce(addr(3, 1), case.noise())
        case.bad_cce(addr(3, 1), case.noise(), "SHORT", 3)
        case.cce(addr(4, 0), quiet_cce(case))
        case.cce(addr(4, 1), quiet_cce(case))
        case.bad_cce(addr(4, 1), case.noise(), "SHORT", 2)
        case.cce(addr(4, 1), quiet_cce(case))
        case.cce(addr(5, 0), case.noise())
        case.cce(addr(5, 1), case.noise())
        case.cce(last - 1, quiet_cce(case))
        case.sync()
        if tail is None:
            case.strobe()
        else:
            case.last_beat_strobe(last, quiet_cce(case) if tail == "quiet" else case.noise())
        (res,) = last_results(case)
        screened = {job.first_cce for job in res.jobs if job.result.screened and job.carrier == 3}
        assert (62 in screened) == (tail == "quiet") and (62 in {j.first_cce for j in res.jobs if j.carrier == 3}) \
            == (tail is not None)
        case.check()
        case.r("ERR_FRAMING", case.model.errors["framing"])

    for tail in ("loud", None, "quiet", None, "loud", "quiet"):
        slot(tail)
    return case


def case_screen_al():
    """The pre-screen and the adaptive list on together: in one slot quiet sets that the screen
    retires beside DCIs that the first pass finds, DCIs found only after escalating and weak ones
    that escalate and stay undetected, with early termination on and then off. CNT_SCREENED and
    CNT_ESCALATED are both compared."""
    case = Case("screen_al", 162)
    case.bus(aw=20, w=20, b=6, gap=10, apb=3)
    sizes = [40, 60, 24, 100]
    cfg = four_carriers(case, sizes)
    base_setup(case, cfg, al=True, screen=True, screen_thresh=SCREEN_WRITTEN)
    table = slot_table(20)
    case.table(table)
    for et in (True, False):
        case.w("CTRL", value=case.ctrl_word(et=et, screen=True))
        mixed_slot_data(case, table, cfg, sizes, et=et, quiet=True)
        case.strobe()
        assert_mix(case, ("first", "second", "missed"))
        screened, decoded = screened_jobs(case)
        assert screened and decoded
        case.check()
    return case


def case_screen_counters():
    """CNT_SCREENED over consecutive slots: two slots with different numbers of screened jobs, a
    slot with the screen off, an empty slot, then a reset while a slot with screened jobs
    decodes. After the reset CNT_SCREENED reads 0, SCREEN_ENABLE is set again and every
    SCREEN_THRESH holds its reset value, and the next slot screens by those."""
    case = Case("screen_counters", 163)
    case.bus(aw=10, w=10, b=4, gap=10, apb=2)
    table = screen_table()
    require_reset_thresholds(screen_tables_used(table))
    cfg = screen_setup(case, SCREEN_WRITTEN)
    counts = []
    for entries, screen in ((table, True), (table[:20], True), (table, False), ([], True), (table, True)):
        if screen != case.model.screen_enable:
            case.w("CTRL", value=case.ctrl_word(screen=screen))
        case.table(entries)
        screen_slot_data(case, entries, cfg, SCREEN_SIZES, SCREEN_WRITTEN)
        case.strobe()
        (res,) = last_results(case)
        counts.append(res.counters[9])
        case.check()
        case.r("CNT_SCREENED", counts[-1])
        case.w("CNT_SCREENED", value=0, err=1)
        case.r("CNT_SCREENED", counts[-1])
    assert counts[0] > counts[1] > 0 and counts[2:4] == [0, 0] and counts[4] == counts[0]

    # reset while a slot with screened jobs decodes
    screen_slot_data(case, table, cfg, SCREEN_SIZES, SCREEN_WRITTEN)
    case.strobe()
    case.idle(400)
    case.reset(cfg[0][3], case.noise())
    for reg, value in (("CTRL", case.model.ctrl_value()), ("CNT_SLOT", 0), ("CNT_SCREENED", 0), ("CNT_JOBS", 0)):
        case.r(reg, value)
    for t in range(MSTOP_TABLE_COUNT):
        case.r("SCREEN_THRESH", SCREEN_THRESH_RESET[t], t)
    base_setup(case, cfg, screen=True)
    case.table(table)
    screen_slot_data(case, table, cfg, SCREEN_SIZES, SCREEN_THRESH_RESET)
    case.strobe()
    (res,) = last_results(case)
    assert res.counters[9] > 0
    case.check()
    return case


def case_reset_screen_al():
    """Resets with the pre-screen and the adaptive list on: while the walk and the screen handle
    a slot, once a descriptor burst is part-way out, and in a stream packet with a SCREEN_THRESH
    write held across the reset. After each reset CTRL, MARGIN_THRESH, the gate and screen
    thresholds and the per-slot counters read their reset values, and a slot with both features
    on again decodes as the model says. Its first CCE is the packet offered in the first cycle
    after the reset."""
    case = Case("reset_screen_al", 171)
    case.bus(aw=30, w=30, b=8, gap=10, apb=3)
    sizes = [40, 60, 24, 100]
    cfg = four_carriers(case, sizes)
    table = slot_table(10)
    base_setup(case, cfg, al=True, screen=True)
    case.table(table)

    def reset_values():
        for reg in ("CTRL", "MARGIN_THRESH", "STATUS", "SLOT_COUNT", "CNT_SLOT", "CNT_JOBS", "CNT_ESCALATED",
                    "CNT_SCREENED", "ERR_FRAMING", "ERR_STROBE", "DESC_WR_IDX", "STAT_WR_IDX", "TABLE_COUNT",
                    "IRQ_PENDING", "MSTOP_BOUNDS"):
            case.r(reg, readable(case, reg))
        for t in range(MSTOP_TABLE_COUNT):
            case.r("GATE_THRESH", readable(case, "GATE_THRESH", t), t)
            case.r("SCREEN_THRESH", readable(case, "SCREEN_THRESH", t), t)

    for n, (when, tail, hold, wait) in enumerate((("NOW", False, None, 40), ("BURST", False, None, 0),
                                                  ("PACKET", True, ("SCREEN_THRESH", 0x123), 300))):
        mixed_slot_data(case, table, cfg, sizes, quiet=True)
        case.strobe()
        if wait:
            case.idle(wait)
        if when == "PACKET":
            for addr in used_addrs(table, cfg)[:3]:
                case.cce(addr, case.noise())
        c = n % 2
        first = cfg[c][3] + 48
        dci = case.dci(sizes[c], cfg[c][0][c], 4)
        case.reset(first, dci[0], when=when, tail=tail, hold=hold)
        assert case.model.ctrl_value() == CTRL_ET_ENABLE | CTRL_SCREEN_ENABLE
        reset_values()

        # a slot with the screen and the list on again, whose first entry is the DCI begun at the reset
        base_setup(case, cfg, al=True, screen=True)
        entries = [entry_word(48, AL_CODE[4], c, 1 << c)] + table[1:8]
        case.table(entries)
        for i in range(1, 4):
            case.cce(first + i, dci[i])
        mixed_slot_data(case, entries[1:], cfg, sizes, quiet=True)
        case.strobe()
        (res,) = last_results(case)
        assert (res.records[0].alts[0][2] >> 24) & 3 == OUT_DETECTED, "the DCI begun at the reset is not found"
        case.check()
        case.r("SLOT_COUNT", 1)
        case.table(table)
    return case


# ----------------------------------------------------------------------------
# Feature interplay
# ----------------------------------------------------------------------------

# Carrier sizes with the PBCH payload among them, so that an AL8 PDCCH entry can share a PBCH
# job. At the reset boundaries they are K = 64, 56, 48 and 124, classes 1, 1, 0 and 2.
MIX_SIZES = [40, 32, 24, 100]
MIX_CCE_COUNT = 64
# Entries of every carrier as (AL, first CCE, size positions, PBCH entry, contents). The set at
# CCE 4 is named again with two sizes and the PBCH region at CCE 24 by an A = 32 PDCCH entry,
# so jobs are shared, and the two-size entry at CCE 16 is screened on one size only.
MIX_LAYOUT = [
    (4, 0, (0,), False, "second"),
    (4, 4, (1,), False, "first"),
    (4, 8, (2,), False, "quiet"),
    (4, 12, (3,), False, "weak"),
    (4, 16, (0, 2), False, "between"),
    (2, 20, (2,), False, "first"),
    (1, 22, (0,), False, "quiet"),
    (8, 24, (), True, "region"),
    (8, 24, (1,), False, "region"),
    (16, 32, (0, 3), False, "noise"),
    (4, 4, (1, 3), False, "first"),
]
# What the PBCH region of each carrier holds: a PBCH or an A = 32 DCI that only the second pass
# of the shared job finds, quiet CCEs that the screen retires, and a clean PBCH
MIX_REGIONS = ("pbch_second", "quiet", "dci_second", "pbch")
# Cycles after the turn of the cutting strobes: past the walk of the 44-entry slot, about where
# the bucket pass ends, and in the first and second passes of the decodes
MIX_STROBE_AT = (130, 700, 1600, 3200)
# Mid-slot CTRL writes that switch ET_ENABLE, AL_ENABLE and SCREEN_ENABLE together, and the
# MARGIN_THRESH write of mix_live
MIX_LIVE_MID = (1400, 2400)
MIX_MARGIN_MID = 1800
# Offsets of the refused SCREEN_THRESH and GATE_THRESH writes in the same slots
MIX_STATIC_AT = (40, 60)
# Thresholds that mix_live writes once idle, 100 units a CCE above those of the other cases
MIX_SCREEN_LATER = [t + 100 for t in SCREEN_WRITTEN]
MIX_RANDOM_SEEDS = (1, 2, 3, 4)
MIX_RANDOM_SEED_BASE = 70_000


def mix_table():
    """The entries of MIX_LAYOUT on every carrier, carriers interleaved, with priorities that
    put PBCH, screened and escalating jobs in every bucket."""
    rows = []
    for n, (al, first, sizes, pbch, _) in enumerate(MIX_LAYOUT):
        for c in range(NUM_CARRIERS):
            prio = (n + c) % 4
            if pbch:
                rows.append(pbch_word(first, c, prio=prio))
            else:
                rows.append(entry_word(first, AL_CODE[al], c, sum(1 << p for p in sizes), prio=prio))
    return rows


def mix_setup(case, cfg, al=True, screen=True, et=True, desc_log=8, margin=None, gate=None):
    """Rings, carriers and settings, with the thresholds of the screen cases written while idle."""
    case.rings(desc_log)
    for c, setting in cfg.items():
        case.carrier(c, *setting)
    case.start(et=et, margin=margin, al=al, gate=gate, screen=screen, screen_thresh=SCREEN_WRITTEN)


def mix_carriers(case):
    return {c: (case.random_rntis(), 0xFF, list(MIX_SIZES), 64 * c, MIX_CCE_COUNT) for c in range(NUM_CARRIERS)}


def mix_cces(case, kind, c, word, cfg, et):
    """The CCEs of one set of MIX_LAYOUT, or None for noise."""
    first, mask = word & 0xFF, (word >> 16) & 0xF
    al = 1 << ((word >> 8) & 7)
    rntis, valid = cfg[c][0], cfg[c][1]
    tx = (first // 4 + c) % 8
    et = et and BUILD["early"]
    if kind == "region":
        kind = MIX_REGIONS[c]
    if kind == "second":
        return escalated_dci(case, MIX_SIZES[mask.bit_length() - 1], rntis, valid, tx, al, et=et)
    if kind == "first":
        return case.dci(MIX_SIZES[mask.bit_length() - 1], rntis[tx], al)
    if kind == "weak":
        return case.dci(MIX_SIZES[mask.bit_length() - 1], rntis[tx], al, WEAK_DCI_ESN0[al][-1])
    if kind == "quiet":
        return [quiet_cce(case) for _ in range(al)]
    if kind == "between":
        thresholds = case.model.screen
        limits = sorted(thresholds[4 * AL_CODE[al] + mstop_code_class(MIX_SIZES[p] + 24, case.model.bounds)] * al
                        for p in range(4) if (mask >> p) & 1)
        assert limits[-1] - limits[0] >= 2
        return crafted_set(case.rng, (limits[0] + limits[-1]) // 2, al)
    if kind == "pbch_second":
        return escalated_pbch(case, rntis, valid, et=et, dci=True)
    if kind == "dci_second":
        return escalated_dci(case, PBCH_A, rntis, valid, tx, 8, et=et, pbch=True)
    if kind == "pbch":
        return case.pbch()
    return None


def mix_slot_data(case, table, cfg, et=True, skip=(), placed=None):
    """Soft bits of a slot of mix_table, for the ET_ENABLE that its jobs will run with. Addresses
    in skip are not sent and placed gives the CCEs of some sets instead."""
    data = {addr: case.noise() for addr in used_addrs(table, cfg)}
    done = set()
    for n, word in enumerate(table):
        c, first = (word >> 12) & 3, word & 0xFF
        if (c, first) in done:
            continue
        done.add((c, first))
        cces = mix_cces(case, MIX_LAYOUT[n // NUM_CARRIERS][4], c, word, cfg, et)
        for i, llrs in enumerate(cces or ()):
            data[cfg[c][3] + first + i] = llrs
    data.update(placed or {})
    for addr in skip:
        data.pop(addr, None)
    case.deliver(data)


def mix_kinds(case):
    """Kinds of the jobs of the pending slots by carrier: screened, first (found by the first
    pass), second (found after escalating), missed, kept, and pbch_<kind> for PBCH matches."""
    kinds = {c: set() for c in range(NUM_CARRIERS)}
    for res in last_results(case):
        for job in res.jobs:
            r = job.result
            if r is None:
                continue
            if r.screened:
                kinds[job.carrier].add("screened")
                continue
            if r.passed:
                kind = "second" if r.escalated else "first"
            else:
                kind = "missed" if r.escalated else "kept"
            kinds[job.carrier].add(kind)
            if any(m.pbch for m in r.passed):
                kinds[job.carrier].add("pbch_" + kind)
    return kinds


def assert_mix_kinds(case):
    """Every carrier of the pending slots has screened jobs beside first-pass and, in a build
    with the adaptive list, escalated ones, and the PBCH regions hold what MIX_REGIONS says."""
    kinds = mix_kinds(case)
    want = {"screened", "first"} | ({"second", "missed"} if adaptive_built() else set())
    for c in range(NUM_CARRIERS):
        missing = want - kinds[c]
        assert not missing, f"case {case.name}: carrier {c} has no job of kind {', '.join(sorted(missing))}"
    regions = {(job.carrier, job.result.screened) for res in last_results(case) for job in res.jobs
               if job.first_cce == 24 and job.al == AL_CODE[8] and job.result is not None}
    assert (1, True) in regions and (1, False) not in regions, f"case {case.name}: the quiet region is decoded"
    if adaptive_built():
        assert "pbch_second" in kinds[0], f"case {case.name}: no PBCH found after escalating on carrier 0"
    assert "pbch_first" in kinds[3], f"case {case.name}: the clean PBCH of carrier 3 is not found"


def case_mix_carriers():
    """The pre-screen, the adaptive list and PBCH jobs together on all four carriers: screened,
    first-pass, escalated and missed jobs, shared PDCCH and PBCH jobs found after escalating, and
    a screened PBCH region, with early termination on, off, and on with a MARGIN_THRESH."""
    case = Case("mix_carriers", 170)
    case.bus(aw=20, w=20, b=6, gap=10, apb=3)
    cfg = mix_carriers(case)
    mix_setup(case, cfg)
    table = mix_table()
    case.table(table)
    for et, margin in ((True, None), (False, None), (True, AL_MIX_MARGIN)):
        if not et or margin is not None:
            case.w("CTRL", value=case.ctrl_word(et=et, screen=True))
        if margin is not None:
            case.w("MARGIN_THRESH", value=margin)
        mix_slot_data(case, table, cfg, et=et)
        case.strobe()
        if margin is None:
            assert_mix_kinds(case)
        case.check(measure=True)
    case.r("CNT_SLOT", 3)
    return case


def case_mix_strobe():
    """Strobes that cut a slot of mix_table while its screened jobs retire and its escalated
    jobs are in either pass, each followed by a whole slot of the same kind."""
    case = Case("mix_strobe", 171)
    case.bus(aw=10, w=10, b=4, gap=0, apb=1)
    cfg = mix_carriers(case)
    mix_setup(case, cfg)
    table = mix_table()
    case.table(table)
    for offset in MIX_STROBE_AT:
        mix_slot_data(case, table, cfg)
        case.strobe()
        cut = case.model.slot_count
        assert_mix_kinds(case)
        case.idle(offset)
        mix_slot_data(case, table, cfg)
        case.strobe("cut")
        case.cnt_wait(cut)
        case.check()
    return case


def case_mix_live():
    """CTRL writes in mid-slot that switch ET_ENABLE, AL_ENABLE and SCREEN_ENABLE at once, with
    refused SCREEN_THRESH and GATE_THRESH writes in the same slots, then a MARGIN_THRESH write
    with everything on. Each job keeps the ET and AL setting that it latched and each slot
    screens as its turn found the enable. Thresholds written once idle act from the next slot."""
    case = Case("mix_live", 172)
    case.bus(aw=10, w=10, b=4, gap=10, apb=2)
    cfg = mix_carriers(case)
    mix_setup(case, cfg, al=False, screen=False)
    table = mix_table()
    case.table(table)
    used = screen_tables_used_by(table)
    plan = ((dict(et=False, al=True, screen=True), MIX_LIVE_MID[0]),
            (dict(et=True, al=False, screen=False), SWITCH_EARLY_DECODE),
            (dict(et=False, al=True, screen=True), MIX_LIVE_MID[1]),
            (dict(et=True, al=True, screen=True), SWITCH_EARLY_DECODE))
    for n, (change, offset) in enumerate(plan):
        mix_slot_data(case, table, cfg, et=case.model.et_enable)
        case.strobe()
        writes = [(offset, "CTRL", 0, case.ctrl_word(**change)),
                  (MIX_STATIC_AT[0], "SCREEN_THRESH", used[n % len(used)], 0),
                  (MIX_STATIC_AT[1], "GATE_THRESH", used[n % len(used)], GATE_MIDDLE)]
        for at, reg, i, value in sorted(writes):
            case.timed_write(reg, i, value, at)
        case.check()

    # a MARGIN_THRESH write with every feature on, then a slot alone
    mix_slot_data(case, table, cfg)
    case.strobe()
    case.timed_write("MARGIN_THRESH", 0, AL_MIX_MARGIN, MIX_MARGIN_MID)
    case.check()
    for t in used:
        case.r("SCREEN_THRESH", SCREEN_WRITTEN[t], t)
        case.r("GATE_THRESH", case.model.static_value("GATE_THRESH", t), t)

    # new thresholds and gate entries once idle
    case.w("CTRL", value=case.ctrl_word(enable=False, screen=True))
    case.wait_idle()
    case.tables(screen=MIX_SCREEN_LATER, gate=[GATE_MIDDLE] * MSTOP_TABLE_COUNT)
    case.w("CTRL", value=case.ctrl_word(enable=True, screen=True))
    mix_slot_data(case, table, cfg)
    case.strobe()
    case.check()
    return case


def screen_tables_used_by(table):
    """Threshold entries of the jobs of a table of MIX_SIZES carriers."""
    tables = set()
    for word in table:
        al_code, mask, kind = (word >> 8) & 7, (word >> 16) & 0xF, (word >> 28) & 1
        ks = [PBCH_A + 24] if kind else [MIX_SIZES[p] + 24 for p in range(4) if (mask >> p) & 1]
        tables |= {4 * al_code + mstop_code_class(k, MSTOP_BOUNDS_RESET) for k in ks}
    return sorted(tables)


def case_mix_full_ring():
    """A descriptor ring of four entries that the found jobs of a screened and escalating slot
    overflow, with early termination on and then off. The lost descriptors are counted and each
    record's lost_desc bit must match what the ring lacks."""
    case = Case("mix_full_ring", 173)
    case.bus(aw=20, w=20, b=6, gap=10, apb=3)
    cfg = mix_carriers(case)
    mix_setup(case, cfg, desc_log=2)
    table = mix_table()
    case.table(table)
    for et in (True, False):
        if not et:
            case.w("CTRL", value=case.ctrl_word(et=False, screen=True))
        mix_slot_data(case, table, cfg, et=et)
        case.strobe()
        assert_mix_kinds(case)
        (res,) = last_results(case)
        assert len(res.descs) > 4, f"case {case.name}: {len(res.descs)} descriptors do not fill the ring"
        case.check()
        case.r("ERR_DESC_OVF", case.model.errors["desc_ovf"])
    return case


def mix_reset_reads(case):
    """Registers that a reset must restore, read in the cycles after it."""
    for reg, value in (("CTRL", case.model.ctrl_value()), ("MARGIN_THRESH", 0), ("SLOT_COUNT", 0),
                       ("CNT_SLOT", 0), ("CNT_JOBS", 0), ("CNT_ESCALATED", 0), ("CNT_SCREENED", 0),
                       ("DESC_WR_IDX", 0), ("STAT_WR_IDX", 0), ("TABLE_COUNT", 0)):
        case.r(reg, value)
    for t in range(MSTOP_TABLE_COUNT):
        case.r("SCREEN_THRESH", SCREEN_THRESH_RESET[t], t)
        case.r("GATE_THRESH", case.model.static_value("GATE_THRESH", t), t)


def case_mix_reset():
    """Resets with every feature on: in mid-slot while escalated and screened jobs are under way,
    in a descriptor burst, and in a stream packet with a CTRL write held across it. The first
    cycle after each reset carries a stream packet, an APB read and a strobe. Every register
    must read its reset value, and the next slot, whose first CCE came in that first cycle,
    must decode as the model says with all features on again."""
    case = Case("mix_reset", 174)
    case.bus(aw=20, w=20, b=6, gap=10, apb=3)
    cfg = mix_carriers(case)
    table = mix_table()
    # a gate entry off its reset value in a table that no job uses, for the reset to restore
    gate = list(GATE_ENTRIES_RESET)
    gate[min(set(range(MSTOP_TABLE_COUNT)) - set(screen_tables_used_by(table)))] = GATE_MIDDLE
    mix_setup(case, cfg, gate=gate)
    case.table(table)
    first = cfg[0][3] + 4
    held = CTRL_ET_ENABLE | CTRL_AL_ENABLE

    for when, idle, tail, hold in (("NOW", 1500, False, None), ("BURST", 0, False, None),
                                   ("PACKET", 600, True, ("CTRL", held))):
        mix_slot_data(case, table, cfg)
        case.strobe()
        assert_mix_kinds(case)
        if idle:
            case.idle(idle)
        if when == "PACKET":
            for addr in used_addrs(table, cfg)[:3]:
                case.cce(addr, case.noise())
        dci = case.dci(MIX_SIZES[1], cfg[0][0][(first - cfg[0][3]) // 4 % 8], 4)
        case.reset(first, dci[0], when=when, tail=tail, hold=hold)
        if tail:
            case.sync()
            case.r("ERR_FRAMING", 1)
        mix_reset_reads(case)
        mix_setup(case, cfg, gate=gate)
        case.table(table)
        placed = {first + i: dci[i] for i in range(1, 4)}
        mix_slot_data(case, table, cfg, skip=(first,), placed=placed)
        case.strobe()
        results = last_results(case)
        assert any(job.carrier == 0 and job.first_cce == 4 and job.result.passed
                   for res in results for job in res.jobs if job.result is not None), \
            f"case {case.name}: the DCI whose first CCE came after the reset is not found"
        case.check()
    case.r("SLOT_COUNT", 1)
    return case


def mix_random_case(seed):
    """Random slots in which every feature is drawn again for each slot: ET_ENABLE, AL_ENABLE,
    SCREEN_ENABLE and MARGIN_THRESH between slots, now and then new screen thresholds, gate
    entries and stop tables once idle, PBCH, shared and invalid entries, empty sets, write
    responses with SLVERR, a strobe that cuts the slot or a live write in mid-slot."""
    case = Case(f"mix_random{seed}", MIX_RANDOM_SEED_BASE + seed)
    case.screen_counted = True
    rng = case.rng
    case.bus(aw=int(rng.integers(0, 50)), w=int(rng.integers(0, 50)), b=int(rng.integers(0, 16)),
             gap=int(rng.integers(0, 50)), apb=int(rng.integers(1, 8)))
    cfg = {c: soak_carrier(case, c) for c in range(NUM_CARRIERS)}
    case.rings()
    for c, setting in cfg.items():
        case.carrier(c, *setting)

    def draw():
        return dict(et=rng.random() < 0.6, al=rng.random() < 0.6, screen=rng.random() < 0.7,
                    margin=int(rng.choice(SOAK_MARGINS)))

    live = draw()
    case.start(et=live["et"], margin=live["margin"], al=live["al"], screen=live["screen"],
               screen_thresh=soak_screen_thresholds(rng))
    slots = 8
    cut_next = False
    for slot in range(slots):
        last = slot == slots - 1
        cutting, cut_next = cut_next, False
        if not cutting:
            # static settings once idle, then the live ones
            if slot and rng.random() < 0.35:
                case.w("CTRL", value=case.ctrl_word(enable=False, screen=live["screen"]))
                case.wait_idle()
                gate = [int(rng.choice([0, 1, GATE_MIDDLE, MSTOP_ENTRY_MAX])) for _ in range(MSTOP_TABLE_COUNT)]
                case.tables(screen=soak_screen_thresholds(rng), gate=gate)
                for write in soak_static_writes(rng, int(rng.integers(0, 3))):
                    case.w(*write)
            live = draw()
            case.w("MARGIN_THRESH", value=live["margin"])
            case.w("CTRL", value=case.ctrl_word(enable=True, et=live["et"], al=live["al"], screen=live["screen"]))
        if rng.random() < 0.1:
            c = int(rng.integers(0, NUM_CARRIERS))
            cfg[c] = soak_carrier(case, c)
            case.carrier(c, *cfg[c])
        case.table(soak_entries(case, cfg))
        soak_deliver(case, case.model.shadow, screen=True)
        if rng.random() < 0.15:
            case.slverr(int(rng.integers(1, 4)))
        case.strobe("cut" if cutting else "idle")
        event = str(rng.choice(["none", "live", "cut"], p=[0.55, 0.25, 0.2]))
        if event == "live" and not cutting:
            soak_live_write(case, live, screen=True)
        elif event == "cut" and not (last or cutting):
            case.idle(int(rng.integers(100, 4000)))
            cut_next = True
            continue
        case.check()
    case.r("SLOT_COUNT", case.model.slot_count)
    return case


CASES_SCREEN = [case_screen_mix, case_screen_pbch_empty, case_screen_enable_switch, case_screen_static,
                case_screen_shared, case_screen_strobe, case_screen_equal_metrics, case_screen_occupied,
                case_screen_strobe_walk, case_screen_thresh_limits, case_screen_enable_strobe, case_screen_store,
                case_screen_al, case_screen_counters, case_write_before_strobe, case_reset_screen_al]


CASES_ADAPTIVE = [case_al_mix, case_al_pbch, case_al_switch, case_al_margin_switch, case_et_pair, case_gate_static,
                  case_al_throughput, case_al_found_throughput, case_al_et_throughput,
                  case_al_et_found_throughput, case_al_strobe]


CASES_PBCH = [case_pbch_mix, case_pbch_four_sizes, case_pbch_shared, case_pbch_region_end, case_pbch_invalid,
              case_pbch_strobe_pending, case_pbch_reset, case_pbch_et_switch, case_pbch_lost_desc]

CASES_MIX = [case_mix_carriers, case_mix_strobe, case_mix_live, case_mix_full_ring, case_mix_reset]

CASES_REDUCED = [case_gate, case_gate_levels, case_gate_pending, case_gate_ring]

CASES_DIRECTED = [case_carriers, case_al_levels, case_rm_boundary, case_same_set_prio, case_equal_sizes,
                  case_overlap, case_all_rntis, case_invalid, case_strobe_pending, case_close_strobes,
                  case_stall_queue, case_straddle, case_commit_strobe, case_empty_table, case_full_ring,
                  case_bus_error, case_reset, case_throughput, case_lost_desc, case_framing, case_et_switch,
                  case_lost_part, case_mstop_switch, case_margin_switch, case_mstop_level_switch, case_mstop_classes,
                  case_mstop_static, case_regs] + CASES_PBCH + CASES_ADAPTIVE + CASES_SCREEN + CASES_MIX
RANDOM_SEEDS = (1, 2, 3)
# Soak seeds kept as cases of each build, because they failed there, without and with the pre-screen
SOAK_KEPT = {}
SOAK_SCREEN_KEPT = {}

# Cases written for each build when no names are given
BUILD_CASES = {
    "default": None,
    "no_fast": ["carriers", "al_levels", "rm_boundary", "same_set_prio", "equal_sizes", "overlap", "all_rntis",
                "invalid", "strobe_pending", "close_strobes", "stall_queue", "straddle", "commit_strobe",
                "empty_table", "full_ring", "bus_error", "reset", "throughput", "random1", "random2", "random3"],
    "one_engine": ["throughput", "strobe_pending", "reset", "random1", "pbch_mix", "pbch_reset", "mstop_classes",
                   "mstop_static", "al_mix", "al_pbch", "et_pair", "gate_static", "al_throughput",
                   "al_found_throughput", "al_strobe", "screen_mix", "screen_static", "screen_thresh_limits",
                   "screen_al", "mix_carriers", "mix_strobe", "mix_reset", "mix_random1"],
    "no_et": ["throughput", "strobe_pending", "et_switch", "random1", "pbch_mix", "pbch_shared", "pbch_et_switch",
              "mstop_classes", "mstop_static", "al_mix", "al_pbch", "al_switch", "al_margin_switch", "et_pair",
              "gate_static", "al_throughput", "al_found_throughput", "al_strobe", "screen_mix", "screen_static",
              "screen_occupied", "screen_thresh_limits", "screen_al", "mix_carriers", "mix_strobe", "mix_reset",
              "mix_random1"],
    "no_al": ["throughput", "strobe_pending", "reset", "et_switch", "margin_switch", "random1", "pbch_mix",
              "pbch_shared", "mstop_static", "regs", "al_mix", "al_pbch", "al_switch", "al_margin_switch", "et_pair",
              "gate_static", "al_throughput", "al_found_throughput", "al_strobe", "screen_mix", "screen_static",
              "screen_thresh_limits", "screen_al", "reset_screen_al", "mix_carriers", "mix_strobe", "mix_reset",
              "mix_random1"],
    "reduced": ["gate", "gate_levels", "gate_pending", "gate_ring"],
}


def seed_list(text):
    """Seeds written as 7, 10-19 or a comma-separated mix of both."""
    seeds = []
    for part in text.split(","):
        low, _, high = part.partition("-")
        seeds += range(int(low), int(high or low) + 1)
    return seeds


def all_cases():
    """(name, maker) of every case of the build."""
    if BUILD["name"] == "reduced":
        for make in CASES_REDUCED:
            yield make.__name__[len("case_"):], make
        return
    for make in CASES_DIRECTED:
        yield make.__name__[len("case_"):], make
    for seed in RANDOM_SEEDS:
        yield f"random{seed}", lambda seed=seed: random_case(seed)
    for seed in MIX_RANDOM_SEEDS:
        yield f"mix_random{seed}", lambda seed=seed: mix_random_case(seed)
    for seed in SOAK_KEPT.get(BUILD["name"], ()):
        yield f"soak{seed}", lambda seed=seed: soak_case(seed)
    for seed in SOAK_SCREEN_KEPT.get(BUILD["name"], ()):
        yield f"soak_screen{seed}", lambda seed=seed: soak_case(seed, screen=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("names", nargs="*", help="cases to write (default: all)")
    parser.add_argument("--build", choices=sorted(BUILDS), default="default")
    parser.add_argument("--out", default=str(CASES), help="folder for the case files")
    parser.add_argument("--soak", metavar="SEEDS", help="write soak cases of these seeds (e.g. 100-199) instead")
    parser.add_argument("--screen", action="store_true", help="soak cases with the pre-screen")
    args = parser.parse_args()
    BUILD["name"] = args.build
    BUILD["engines"], BUILD["fast"], BUILD["early"], BUILD["nmax_log"], BUILD["adaptive"] = BUILDS[args.build]
    set_n_max_log(BUILD["nmax_log"])
    folder = pathlib.Path(args.out)
    folder.mkdir(parents=True, exist_ok=True)
    if args.soak:
        prefix = "soak_screen" if args.screen else "soak"
        cases = [(f"{prefix}{seed}", lambda seed=seed: soak_case(seed, args.screen)) for seed in seed_list(args.soak)]
        names = None
    else:
        cases = all_cases()
        names = args.names or BUILD_CASES[args.build]
    for name, make in cases:
        if names and name not in names:
            continue
        try:
            case = make()
        except ScreenResetUnset as error:
            # The cases at the reset thresholds wait for the thresholds of the model study, and
            # only a case named on the command line stops the run
            if args.names:
                raise
            print(f"top_{name}.txt not written: {error}")
            continue
        assert case.name == name
        path = case.write(folder)
        print(f"{path}: {len(case.lines)} lines")


if __name__ == "__main__":
    main()
