#!/usr/bin/env python3
"""Plant bugs one at a time in copies of the LPDDR model and run its bench.

Every bug must make at least one test of the bench fail. A copy that does
not build, or a run without its closing line, counts as a missed bug.
"""

import argparse
import pathlib
import re
import subprocess
import sys

MODEL = pathlib.Path("dv/tb/tb_lpddr.sv")
BENCH = pathlib.Path("dv/unit/lpddr/tb_lpddr_selftest.sv")

BUGS = {
    "latency_swapped": (
        "(hit ? longint'(hit_latency) : longint'(miss_latency))",
        "(hit ? longint'(miss_latency) : longint'(hit_latency))",
    ),
    "hit_latency_plus_one": (
        "(hit ? longint'(hit_latency) : longint'(miss_latency))",
        "(hit ? longint'(hit_latency) + 1 : longint'(miss_latency))",
    ),
    "refresh_lets_bursts_start": (
        "      if (in_refresh(cycle)) begin\n        close_rows();\n      end else begin",
        "      if (in_refresh(cycle)) close_rows();\n      begin",
    ),
    "refresh_keeps_rows": (
        "      if (in_refresh(cycle)) begin\n        close_rows();",
        "      if (in_refresh(cycle)) begin\n",
    ),
    "half_the_banks": (
        "int'(chunk % longint'(BANKS))",
        "int'(chunk % longint'(BANKS / 2))",
    ),
    "hit_on_any_open_row": (
        "if (row_open[bank] && open_row[bank] == row) begin",
        "if (row_open[bank]) begin",
    ),
    "write_error_lost": (
        "response.resp = request.error ? RESP_SLVERR : RESP_OKAY;",
        "response.resp = RESP_OKAY;",
    ),
    "read_error_lost": (
        "beat.resp = request.error ? RESP_SLVERR : RESP_OKAY;",
        "beat.resp = RESP_OKAY;",
    ),
    "failed_write_stored": (
        "      if (!request.error) begin\n        store_beat",
        "      if (1'b1) begin\n        store_beat",
    ),
    "error_count_skips_one": (
        "    requests_seen[direction]++;\n",
        "    requests_seen[direction] += 2;\n",
    ),
    "strobe_unchecked": (
        "if (s_ddr_wstrb !== '1 && !w_run_strobe_bad) begin",
        "if (1'b0) begin",
    ),
    "strobe_ignored": (
        "if (strobe[lane]) beat[8*lane+:8]",
        "beat[8*lane+:8]",
    ),
    "alignment_of_a_beat": (
        "if (addr[$clog2(BURST_BYTES)-1:0] != '0) begin",
        "if (addr[BEAT_SHIFT-1:0] != '0) begin",
    ),
    "early_wlast_unchecked": (
        "if (s_ddr_wlast === 1'b1 && w_run_beats < BURST_BEATS) begin",
        "if (1'b0) begin",
    ),
    "id_unchecked": (
        "end else if (id != id_first[direction]) begin",
        "end else if (1'b0) begin",
    ),
    "reads_limit_65": (
        "reads_outstanding < MAX_READS",
        "reads_outstanding <= MAX_READS",
    ),
    "hold_r_ignored": ("&& !hold_r &&", "&&"),
    "rlast_early": (
        "beat.last = n + 1 == request.beats;",
        "beat.last = n + 2 == request.beats;",
    ),
    "hits_not_cleared": ("    row_hits = 0;\n", ""),
    "writes_unlimited_a_cycle": (
        "        if (aw_queue.size() != 0 && w_bursts.size() != 0) start_write();",
        "        while (aw_queue.size() != 0 && w_bursts.size() != 0) start_write();",
    ),
    "refresh_window_early": (
        "return at % refresh_period >= refresh_period - refresh_length;",
        "return at % refresh_period + 1 >= refresh_period - refresh_length;",
    ),
    "read_before_write": (
        "        if (aw_queue.size() != 0 && w_bursts.size() != 0) start_write();\n"
        "        if (ar_queue.size() != 0) start_read();",
        "        if (ar_queue.size() != 0) start_read();\n"
        "        if (aw_queue.size() != 0 && w_bursts.size() != 0) start_write();",
    ),
}


def run_bug(name, model, build, seed):
    old, new = BUGS[name]
    if model.count(old) != 1:
        return f"{name}: pattern not found once in the model"
    folder = build / name
    folder.mkdir(parents=True, exist_ok=True)
    copy = folder / "tb_lpddr.sv"
    copy.write_text(model.replace(old, new))
    built = subprocess.run(
        ["verilator", "--binary", "--build-jobs", "2", "--timing", "--assert", "-Wno-fatal",
         "-Wno-lint", "-Wno-style", "--x-initial", "unique", "--x-assign", "unique",
         "-Wno-TIMESCALEMOD", f"-I{BENCH.parent}", "--top-module", "tb_lpddr_selftest",
         "--Mdir", str(folder / "obj"), str(copy), str(BENCH)],
        stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True, check=False)
    (folder / "build.log").write_text(built.stdout)
    if built.returncode != 0:
        return f"{name}: build error"
    try:
        ran = subprocess.run(
            [str(folder / "obj" / "Vtb_lpddr_selftest"), f"+seed={seed}",
             f"+verilator+seed+{seed}", "+verilator+error+limit+1000"],
            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True, check=False,
            timeout=600)
    except subprocess.TimeoutExpired:
        return f"{name}: time-out"
    (folder / "run.log").write_text(ran.stdout)
    if not re.search(r"^\d+ passed, \d+ failed", ran.stdout, re.M):
        return f"{name}: no result line"
    failing = re.findall(r"^FAIL (\S+?):", ran.stdout, re.M)
    if not failing:
        return f"{name}: not caught"
    print(f"{name}: caught by {' '.join(failing)}", flush=True)
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True, type=pathlib.Path)
    parser.add_argument("--seed", default=1, type=int)
    parser.add_argument("bugs", nargs="*")
    args = parser.parse_args()
    model = MODEL.read_text()
    names = args.bugs or list(BUGS)
    missed = []
    for name in names:
        problem = run_bug(name, model, args.build, args.seed)
        if problem:
            print(problem, flush=True)
            missed.append(name)
    print(f"{len(names) - len(missed)} caught, {len(missed)} missed")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
