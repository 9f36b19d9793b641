#!/usr/bin/env python3
"""Self-tests of the layout report and of the known-failure rule of the test runner."""
import importlib.util
import json
import pathlib
import subprocess
import sys
import tempfile
import unittest

SCRIPTS = pathlib.Path(__file__).resolve().parent


def load(name):
    spec = importlib.util.spec_from_file_location(name, SCRIPTS / f"{name}.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


run_tests = load("run_tests")

# Layout build
BUILD = "csr"

PASSING_CORNERS = [
    "slack WC setup worst 12.34 total_negative 0.00",
    "slack WC hold worst 8.50 total_negative 0.00",
    "slack BC setup worst 40.10 total_negative 0.00",
    "slack BC hold worst 3.20 total_negative 0.00",
    "slack WC recovery worst 25.00",
    "slack WC removal worst 11.40",
    "slack BC recovery worst 60.70",
    "slack BC removal worst 5.30",
    "reset pins 12 untimed 0",
    "nets signal 3480 unrouted 0",
]

PASSING_SIZE = {
    "finish__design__instance__count__stdcell": 4210,
    "finish__design__instance__count__macros": 0,
    "finish__design__instance__area": 812.4,
    "finish__design__instance__utilization": 0.41,
}

STEP_LOGS = {
    "2_1_floorplan.log": "Elapsed time: 0:04.91[h:]min:sec. CPU time: user 4.70 sys 0.18 (99%). Peak memory: 301244KB.\n",
    "5_2_route.log": "Elapsed time: 1:02:13.40[h:]min:sec. CPU time: user 9012.11 sys 40.02 (241%). Peak memory: 8412096KB.\n",
}

FIGURES = ["routed nets", "router DRC", "reset pins", "unparsed line", "repeated line", "cells", "macros",
           "area um^2", "utilization %", "flow run time"]
FIGURES += [f"{check} slack {corner}" for corner in ("WC", "BC")
            for check in ("setup", "hold", "recovery", "removal")]


def corners(replace=None, drop=(), extra=()):
    """The passing corners report, with lines named by their start replaced or dropped."""
    replace = replace or {}
    starts = list(replace) + list(drop)
    lines = []
    for line in PASSING_CORNERS:
        start = next((s for s in starts if line.startswith(s)), None)
        if start in replace:
            lines.append(replace[start])
        elif start is None:
            lines.append(line)
    unused = [s for s in starts if not any(line.startswith(s) for line in PASSING_CORNERS)]
    assert not unused, f"no line starts with {unused}"
    return lines + list(extra)


def layout_report(corner_lines=PASSING_CORNERS, route=None, size=PASSING_SIZE, step_logs=STEP_LOGS):
    route = {"detailedroute__route__drc_errors": 0} if route is None else route
    with tempfile.TemporaryDirectory() as tmp:
        work = pathlib.Path(tmp) / BUILD
        logs = work / "logs" / "asap7" / "hnd" / "base"
        reports = work / "reports" / "asap7" / "hnd" / "base"
        logs.mkdir(parents=True)
        reports.mkdir(parents=True)
        (reports / "6_corners.rpt").write_text("".join(line + "\n" for line in corner_lines))
        (logs / "5_2_route.json").write_text(json.dumps(route))
        (logs / "6_report.json").write_text(json.dumps(size))
        for name, text in step_logs.items():
            (logs / name).write_text(text)
        return subprocess.run([sys.executable, str(SCRIPTS / "pnr_report.py"), "--name", BUILD, str(work)],
                              capture_output=True, text=True)


def figure_lines(result):
    """Status of every figure line by its label. A line of no known label is kept whole."""
    prefix = f"pnr {BUILD}: "
    status = {}
    for line in result.stdout.splitlines():
        if not line.startswith(prefix) or not line.endswith((" pass", " FAIL")):
            continue
        body = line[len(prefix):]
        label = next((f for f in FIGURES if body.startswith(f + " ")), body)
        status.setdefault(label, []).append(line.rsplit(" ", 1)[1])
    return status


class LayoutReport(unittest.TestCase):

    def assert_passes(self, result):
        self.assertEqual(result.returncode, 0, result.stdout)
        self.assertEqual(result.stdout.splitlines()[-1], f"pnr {BUILD}: PASSED")
        status = figure_lines(result)
        expected = [f for f in FIGURES if f not in ("unparsed line", "repeated line")]
        self.assertEqual(sorted(status), sorted(expected), result.stdout)
        self.assertTrue(all(s == ["pass"] for s in status.values()), result.stdout)

    def assert_fails(self, result, *figures):
        self.assertEqual(result.returncode, 1, result.stdout)
        self.assertEqual(result.stdout.splitlines()[-1], f"pnr {BUILD}: FAILED")
        failed = {label for label, s in figure_lines(result).items() if "FAIL" in s}
        self.assertEqual(failed, set(figures), result.stdout)

    def test_complete_build_passes(self):
        self.assert_passes(layout_report())

    # setup and hold

    def test_negative_setup(self):
        lines = corners({"slack WC setup": "slack WC setup worst -6.75 total_negative -120.40"})
        self.assert_fails(layout_report(lines), "setup slack WC")

    def test_negative_hold(self):
        lines = corners({"slack BC hold": "slack BC hold worst -2.15 total_negative -18.40"})
        self.assert_fails(layout_report(lines), "hold slack BC")

    # reset checks

    def test_negative_removal_at_bc(self):
        lines = corners({"slack BC removal": "slack BC removal worst -4.10"})
        self.assert_fails(layout_report(lines), "removal slack BC")

    def test_negative_recovery_at_wc(self):
        lines = corners({"slack WC recovery": "slack WC recovery worst -31.62"})
        self.assert_fails(layout_report(lines), "recovery slack WC")

    def test_untimed_reset_pins(self):
        lines = corners({"reset pins": "reset pins 12 untimed 3"})
        self.assert_fails(layout_report(lines), "reset pins")

    def test_missing_reset_pin_line(self):
        self.assert_fails(layout_report(corners(drop=["reset pins"])), "reset pins")

    def test_no_removal_check_with_reset_pins(self):
        for corner in ("WC", "BC"):
            with self.subTest(corner=corner):
                lines = corners({f"slack {corner} removal": f"slack {corner} removal none"})
                self.assert_fails(layout_report(lines), f"removal slack {corner}")

    def test_no_reset_checks_without_reset_pins(self):
        none = {f"slack {corner} {check}": f"slack {corner} {check} none"
                for corner in ("WC", "BC") for check in ("recovery", "removal")}
        lines = corners({**none, "reset pins": "reset pins 0 untimed 0"})
        self.assert_passes(layout_report(lines))

    def test_missing_removal_line_at_bc(self):
        self.assert_fails(layout_report(corners(drop=["slack BC removal"])), "removal slack BC")

    # report format

    def test_repeated_slack_line(self):
        lines = corners({"slack BC hold": "slack BC hold worst -9.00 total_negative -9.00"},
                        extra=["slack BC hold worst 2.00 total_negative 0.00"])
        self.assert_fails(layout_report(lines), "hold slack BC", "repeated line")

    def test_repeated_reset_pins_line(self):
        lines = corners({"reset pins": "reset pins 12 untimed 4"}, extra=["reset pins 12 untimed 0"])
        self.assert_fails(layout_report(lines), "reset pins", "repeated line")

    def test_unparsed_line(self):
        lines = corners(extra=["Warning: no clock reaches pin rst_ni"])
        self.assert_fails(layout_report(lines), "unparsed line")

    # routing

    def test_unrouted_nets(self):
        lines = corners({"nets signal": "nets signal 3480 unrouted 2"})
        self.assert_fails(layout_report(lines), "routed nets")

    def test_missing_net_line(self):
        self.assert_fails(layout_report(corners(drop=["nets signal"])), "routed nets")

    def test_router_drc(self):
        self.assert_fails(layout_report(route={"detailedroute__route__drc_errors": 1}), "router DRC")

    def test_missing_drc_count(self):
        self.assert_fails(layout_report(route={"detailedroute__route__wirelength": 51230}), "router DRC")

    # size and run time

    def test_missing_size_figure(self):
        size = {key: value for key, value in PASSING_SIZE.items() if not key.endswith("utilization")}
        self.assert_fails(layout_report(size=size), "utilization %")

    def test_no_step_time(self):
        self.assert_fails(layout_report(step_logs={"2_1_floorplan.log": "[INFO IFP-0001] Added 120 rows\n"}),
                          "flow run time")


# Simulator logs. Verilator names the $fatal by the file's base name and the $stop that
# follows it by the path as the file list gives it.
MEASURE = "measure: 48 decodes of N = 512, worst 912 cycles (K = 140, E = 432), limit 800"
ENGINE_BUDGET = ["[52814000] %Fatal: tb_engine.sv:1227: Assertion failed in TOP.tb_engine: "
                 "budget miss: 3 decodes of N = 512 over the limit of 800 cycles",
                 "%Error: dv/unit/engine/tb_engine.sv:1227: Verilog $stop"]
TOP_BUDGET = ["[91377500] %Fatal: tb_top.sv:1801: Assertion failed in TOP.tb_top: "
              "budget miss: slot 4 took 9120 cycles, budget 8800 (2 misses in the case)",
              "%Error: dv/top/tb_top.sv:1801: Verilog $stop"]
ABORT = "Aborting..."


def simulator_log(lines, exit_code=1):
    """Log text as run_one leaves it, with its exit code line unless exit_code is None."""
    text = "".join(line + "\n" for line in lines)
    if exit_code is not None:
        text += f"\nsimulator exit code {exit_code}\n"
    return text


class KnownFailure(unittest.TestCase):

    def known(self, text):
        with tempfile.TemporaryDirectory() as tmp:
            log = pathlib.Path(tmp) / "run_cycles.log"
            log.write_text(text)
            return run_tests.budget_miss_only(log)

    def test_budget_miss_alone(self):
        for bench, budget in (("engine", ENGINE_BUDGET), ("top", TOP_BUDGET)):
            with self.subTest(bench=bench):
                self.assertTrue(self.known(simulator_log([MEASURE] + budget + [ABORT])))

    def test_budget_miss_with_other_error(self):
        earlier = "[40120000] %Error: tb_engine.sv:934: Assertion failed in TOP.tb_engine: job 7 match 0 payload differs"
        later = "%Error: dv/unit/engine/tb_engine.sv:1140: Verilog $stop"
        for name, lines in (("$error before", [earlier] + ENGINE_BUDGET),
                            ("%Error after", ENGINE_BUDGET + [later])):
            with self.subTest(name):
                self.assertFalse(self.known(simulator_log([MEASURE] + lines + [ABORT])))

    def test_second_fatal(self):
        other = ["[52814000] %Fatal: tb_engine.sv:1211: Assertion failed in TOP.tb_engine: the shared PEs were not exercised",
                 "%Error: dv/unit/engine/tb_engine.sv:1211: Verilog $stop"]
        for name, lines in (("other fatal first", other + ENGINE_BUDGET),
                            ("other fatal after", ENGINE_BUDGET + other),
                            ("two budget misses", ENGINE_BUDGET + TOP_BUDGET),
                            ("second fatal without its stop", ENGINE_BUDGET + other[:1])):
            with self.subTest(name):
                self.assertFalse(self.known(simulator_log([MEASURE] + lines + [ABORT])))

    def test_stop_of_another_line(self):
        stop = "%Error: dv/unit/engine/tb_engine.sv:1233: Verilog $stop"
        self.assertFalse(self.known(simulator_log([MEASURE, ENGINE_BUDGET[0], stop, ABORT])))

    def test_other_fatal_alone(self):
        fatal = ["[31000000] %Fatal: tb_engine.sv:1211: Assertion failed in TOP.tb_engine: the shared PEs were not exercised",
                 "%Error: dv/unit/engine/tb_engine.sv:1211: Verilog $stop"]
        self.assertFalse(self.known(simulator_log([MEASURE] + fatal + [ABORT])))

    def test_exit_code_not_one(self):
        for code in (2, 0, None):
            with self.subTest(exit_code=code):
                self.assertFalse(self.known(simulator_log([MEASURE] + ENGINE_BUDGET + [ABORT], code)))

    def test_pass_mark(self):
        lines = [MEASURE, "TEST PASSED"] + ENGINE_BUDGET + [ABORT]
        self.assertFalse(self.known(simulator_log(lines)))

    def test_wall_clock_time_out(self):
        # run_one writes the time-out in place of the exit code line. The second log keeps
        # the exit code too, so that only the time-out can reject it.
        budget = simulator_log([MEASURE] + ENGINE_BUDGET, None) + "\nwall-clock time-out\n"
        for name, text in (("as run_one writes it", budget),
                           ("with an exit code", budget + "\nsimulator exit code 1\n")):
            with self.subTest(name):
                self.assertFalse(self.known(text))

    def test_watchdog(self):
        engine = ["[100000000] %Fatal: tb_engine.sv:1243: Assertion failed in TOP.tb_engine: watchdog",
                  "%Error: dv/unit/engine/tb_engine.sv:1243: Verilog $stop"]
        top = ["[20000010] %Fatal: tb_top.sv:75: Assertion failed in TOP.tb_top: "
               "watchdog: case not finished after 2000000 cycles, at line 41 (wait)",
               "%Error: dv/top/tb_top.sv:75: Verilog $stop"]
        for bench, lines in (("engine", engine), ("top", top)):
            with self.subTest(bench=bench):
                self.assertFalse(self.known(simulator_log([MEASURE] + lines + [ABORT])))

    def test_missing_log(self):
        with tempfile.TemporaryDirectory() as tmp:
            self.assertFalse(run_tests.budget_miss_only(pathlib.Path(tmp) / "run_cycles.log"))

    def test_empty_log(self):
        self.assertFalse(self.known(""))


class Outcome(unittest.TestCase):

    def test_pass(self):
        self.assertEqual(run_tests.outcome(True, False, False), "PASS")

    def test_listed_run_passes(self):
        self.assertEqual(run_tests.outcome(True, True, False), "UNEXPECTED PASS")

    def test_listed_run_with_known_cause(self):
        self.assertEqual(run_tests.outcome(False, True, True), "KNOWN FAILURE")

    def test_listed_run_without_known_cause(self):
        self.assertEqual(run_tests.outcome(False, True, False), "FAIL")

    def test_unlisted_run_fails(self):
        for cause in (False, True):
            with self.subTest(known_cause=cause):
                self.assertEqual(run_tests.outcome(False, False, cause), "FAIL")


if __name__ == "__main__":
    unittest.main()
