"""Adaptive list: a pass with a list of 2, then one with a list of 8 when the gate lets the job through."""
import dataclasses
from dataclasses import dataclass

from . import cycles
from .decoder import LIST_SIZE, MSTOP_ENTRY_MAX, MSTOP_FRAC, MSTOP_TABLE_COUNT, DecodeJob, DecodeResult, decode

FIRST_LIST = 2

# Gate decision and restart of the second pass, in cycles. An allowance of the cycle estimate,
# not a count of the engine: two cycles for the scaled compare and six to clear the list and the
# CRC state and start the tree walk again.
GATE_CYCLES = 2
RESTART_CYCLES = 6

# A gate entry at its maximum sets no limit: the metric condition always holds
GATE_NO_LIMIT = MSTOP_ENTRY_MAX

# Reset values from the gate study (python3 -m dv.model.adaptive_study gate). No entry lowered the
# noise-only cycles without losing frames, so the list is left off and no entry sets a limit.
AL_ENABLE_RESET = False
GATE_ENTRIES_RESET = (GATE_NO_LIMIT,) * MSTOP_TABLE_COUNT


@dataclass(frozen=True)
class Settings:
    """What a job latches at the start of its decode."""
    et_enable: bool = True
    adaptive: bool = True
    margin_thresh: int = 0


@dataclass
class JobResult:
    passes: list
    list_sizes: tuple
    reported: list
    escalated: bool
    gated: bool
    cycles: tuple

    @property
    def last(self) -> DecodeResult:
        return self.passes[-1]

    @property
    def outcome(self):
        if self.reported:
            return "detected"
        return "terminated early" if self.last.early else "not detected"

    @property
    def total_cycles(self):
        return sum(self.cycles)


def unnormalized_best(res: DecodeResult):
    """Best path's metric before normalization: the normalization sum plus the lowest active metric."""
    live = [m for s, m in enumerate(res.metrics) if (res.active >> s) & 1]
    return res.normsum + (min(live) if live else 0)


def gate_limit(entry, mean):
    """Gate threshold entry scaled by the mean channel magnitude, as the metric stop scales its entries."""
    return (entry * mean) >> MSTOP_FRAC


# Gates: gate(job, first pass) -> True to escalate

def gate_always(job, first):
    return True


def gate_never(job, first):
    return False


def gate_no_metric_stop(job, first):
    return first.early_cause != "metric"


def gate_metric(entry):
    def gate(job, first):
        return entry == GATE_NO_LIMIT or unnormalized_best(first) <= gate_limit(entry, first.mean)
    return gate


def gate_both(entry):
    metric = gate_metric(entry)

    def gate(job, first):
        return gate_no_metric_stop(job, first) and metric(job, first)
    return gate


# The engine's gate is the metric condition alone. The stop condition is left out because the
# stop tables, fitted for a list of 8, end first passes of frames that the second pass finds.
GATE_RULES = {"metric": gate_metric, "stop": lambda entry: gate_no_metric_stop, "both": gate_both}
GATE_RULE = "metric"


def gate_rule(entry):
    return GATE_RULES[GATE_RULE](entry)


def gate_reset(table):
    """Gate of a job whose table index is table, at the reset entries."""
    return gate_rule(GATE_ENTRIES_RESET[table])


def pass_cycles(res: DecodeResult):
    return cycles.decode_cycles(res.acct, early=res.early)


def decode_job(job: DecodeJob, settings=Settings(), gate=gate_always, record_events=False, record_norm=False):
    """Both passes of a job. Each pass starts from the same channel LLRs with a clean list and
    CRC state, and the job's table serves both. A first-pass match counts only at or above the
    latched MARGIN_THRESH, and any other first pass goes to the gate."""
    job = dataclasses.replace(job, et_enable=settings.et_enable)

    if not settings.adaptive:
        res = decode(job, record_events, record_norm, LIST_SIZE)
        kept = [m for m in res.matches if m.margin >= settings.margin_thresh]
        return JobResult([res], (LIST_SIZE,), kept, False, False, (pass_cycles(res),))

    first = decode(job, record_events, record_norm, FIRST_LIST)
    kept = [m for m in first.matches if m.margin >= settings.margin_thresh]
    first_cycles = pass_cycles(first) + GATE_CYCLES
    if kept:
        return JobResult([first], (FIRST_LIST,), kept, False, False, (first_cycles,))
    if not gate(job, first):
        return JobResult([first], (FIRST_LIST,), [], False, True, (first_cycles,))

    second = decode(job, record_events, record_norm, LIST_SIZE)
    kept = [m for m in second.matches if m.margin >= settings.margin_thresh]
    return JobResult([first, second], (FIRST_LIST, LIST_SIZE), kept, True, False,
                     (first_cycles + RESTART_CYCLES, pass_cycles(second)))

