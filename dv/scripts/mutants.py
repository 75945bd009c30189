#!/usr/bin/env python3
# =============================================================================
# mutants.py : Draw, apply and run one-line RTL faults
# =============================================================================
"""draw: picks lines of the unit RTL with shuf (fixed random source), picks a
fault for each from a fixed list of operators and appends rows to the table.
Rows already in the table are kept; a later draw only adds rows.

run: applies each row to a copy of rtl/ under build/mutants, builds the row's
bench against the copy and runs the test the table names for it, or every line
of the bench's tests.txt for a row whose test is still '-'. A row is killed
when a run fails or its watchdog fires. A build error or a wall-clock limit is
not a kill. Only rows of the units given on the command line are run, or the
rows given with --only.

A row listed in the waiver file is not simulated. Its mutated module is proved
equivalent to the original with Yosys instead, and the row holds only when that
proof passes within the time limit. A row whose reason starts with "unproved:"
is waived on its reason alone, neither simulated nor proved, and at most two
rows may be."""

import argparse
import concurrent.futures as futures
import hashlib
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants.tsv"
HEADER = "id\tunit\tfile\tline\tkind\told\tnew\tbench\ttest\n"
FILELIST = "rtl/pyl_link.f"
TL_FILELIST = "rtl/pyl_tl.f"
PROOF_METHOD = "yosys equiv_struct and equiv_induct"
PROOF_CPU_LIMIT = 300
UNPROVED = "unproved:"
MAX_UNPROVED = 2
PROOF_WALL_LIMIT = 1800

# Registers are matched by name, structurally equal logic is paired and every
# pair, output and register is then shown equal by induction from equal state.
PROOF_SCRIPT = """\
read_slang -DSYNTHESIS -I{gold}/rtl {gold_files} --top {top}
prep -flatten -top {top}
rename {top} gold
design -stash gold
read_slang -DSYNTHESIS -I{gate}/rtl {gate_files} --top {top}
prep -flatten -top {top}
rename {top} gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
memory_map
async2sync
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct -icells
equiv_induct
equiv_status -assert
"""

SEQUENTIAL_METHOD = "ABC dsec on AIGER netlists from reset"

# Flattened, bit-level netlist of one module with every register starting at
# zero and the asynchronous resets made synchronous
AIGER_SCRIPT = """\
read_slang -DSYNTHESIS -I{root}/rtl {files} --top {top}
prep -flatten -top {top}
memory_map
async2sync
techmap
dffunmap
setundef -undriven -zero
setundef -init -zero
abc -g AND
opt_clean
write_aiger -zinit {side}.aig
"""

# Unit, its files and the bench whose tests must catch its faults
UNITS = {
    "tx_packer":  (["rtl/pyl_tx_packer.sv"], "dv/unit/packer"),
    "rx_unpacker": (["rtl/pyl_rx_unpacker.sv"], "dv/unit/packer"),
    "retry":      (["rtl/pyl_retry.sv"], "dv/unit/retry"),
    "link_ctrl":  (["rtl/pyl_link_ctrl.sv"], "dv/unit/retry"),
    "tx_encoder": (["rtl/pyl_tx_encoder.sv"], "dv/unit/tx_encoder"),
    "lane":       (["rtl/pyl_lane_tx.sv", "rtl/pyl_lane_rx.sv"], "dv/unit/lane"),
    "rx_decoder": (["rtl/pyl_rx_decoder.sv"], "dv/unit/rx_decoder"),
    "rx_tracker": (["rtl/pyl_rx_tracker.sv"], "dv/unit/rx_tracker"),
    "pwr_mgr":    (["rtl/pyl_pwr_mgr.sv"], "dv/unit/pwr_mgr"),
    "regs":       (["rtl/pyl_regs.sv"], "dv/unit/regs"),
    "tl_req":     (["rtl/pyl_tl_req.sv", "rtl/pyl_tl_req_wr.sv", "rtl/pyl_tl_req_wr_ids.sv",
                    "rtl/pyl_tl_req_rd.sv",
                    "rtl/pyl_tl_req_np.sv", "rtl/pyl_tl_req_order.sv", "rtl/pyl_tl_req_tags.sv",
                    "rtl/pyl_tl_req_cpl.sv",
                    "rtl/pyl_tl_req_cpl_wr.sv", "rtl/pyl_tl_req_room.sv",
                    "rtl/pyl_tl_req_resp.sv", "rtl/pyl_tl_req_resp_b.sv",
                    "rtl/pyl_tl_req_fifo.sv"], "dv/unit/tl_req"),
    "tl_tx":      (["rtl/pyl_tl_tx.sv", "rtl/pyl_tl_tx_queue.sv", "rtl/pyl_tl_tx_credit.sv",
                    "rtl/pyl_tl_tx_format.sv"], "dv/unit/tl_tx"),
    "tl_rx":      (["rtl/pyl_tl_rx.sv", "rtl/pyl_tl_rx_parser.sv", "rtl/pyl_tl_rx_cpl.sv",
                    "rtl/pyl_tl_rx_queue.sv", "rtl/pyl_tl_rx_session.sv"], "dv/unit/tl_rx"),
    "tl_cpl":     (["rtl/pyl_tl_cpl.sv", "rtl/pyl_tl_cpl_wr.sv", "rtl/pyl_tl_cpl_rd.sv",
                    "rtl/pyl_tl_cpl_bresp.sv", "rtl/pyl_tl_cpl_emit.sv"], "dv/unit/tl_cpl"),
    "tl_regs":    (["rtl/pyl_tl_regs.sv"], "dv/unit/tl_regs"),
}

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!])>(?![>=])", ">="),
    (r">=", ">"),
    (r"\+ 1\b", "- 1"),
    (r"- 1\b", "+ 1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r"~(?=[\w(])", ""),
    (r"!(?=[\w(])", ""),
]

CONTROL = re.compile(r"(\bif\b|\bcase\b|state|valid|ready|busy|hold|stall|req|_en\b|empty|full|wait|done|rst)",
                     re.I)
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|logic|localparam|parameter|typedef|"
                  r"function|endfunction|task|endtask|end\b|begin\b|else\s*$|default|assert|assume|cover|"
                  r"\w+\s*:\s*assert|\.|\)|\(|genvar|for\b|always|assign\s+\w+\s*=\s*'0;)")


def candidates(path):
    lines = (ROOT / path).read_text().splitlines()
    in_assert = False
    result = []
    for number, text in enumerate(lines, 1):
        stripped = text.strip()
        if "`PYL_" in text or "assert property" in text:
            in_assert = not stripped.endswith(");") and "`PYL_" in text
            continue
        if in_assert:
            in_assert = not stripped.endswith(");")
            continue
        if not stripped or SKIP.match(text):
            continue
        for pattern, replacement in OPERATORS:
            if re.search(pattern, text):
                new = re.sub(pattern, replacement, text, count=1)
                kind = "control" if CONTROL.search(text) else "data"
                result.append((path, number, kind, text, new))
                break
    return result


def shuf(items, seed):
    source = ROOT / "build" / "mutants" / f"random.{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    # A source of repeated seed digits gave structured permutations, with every
    # pick of a unit from one file, so the bytes are a hash chain of the seed
    source.write_bytes(b"".join(hashlib.sha256(f"{seed}:{block}".encode()).digest()
                                for block in range(2048)))
    text = "\n".join(str(i) for i in range(len(items)))
    out = subprocess.run(["shuf", f"--random-source={source}"], input=text, text=True,
                         capture_output=True, check=True).stdout.split()
    return [items[int(i)] for i in out]


def read_table():
    if not TABLE.exists():
        return []
    rows = []
    for line in TABLE.read_text().splitlines()[1:]:
        if line.strip():
            rows.append(line.split("\t"))
    return rows


def draw(args):
    rows = read_table()
    taken = {(r[2], r[3]) for r in rows}
    next_id = max((int(r[0][1:]) for r in rows), default=0) + 1
    units = args.units or list(UNITS)
    with open(TABLE, "a" if rows else "w") as table:
        if not rows:
            table.write(HEADER)
        for index, unit in enumerate(units):
            files, bench = UNITS[unit]
            pool = [c for f in files if (ROOT / f).exists() for c in candidates(f)]
            pool = [c for c in pool if (c[0], str(c[1])) not in taken]
            control = shuf([c for c in pool if c[2] == "control"], args.seed)
            data = shuf([c for c in pool if c[2] == "data"], args.seed)
            # Units take the odd line in turn, so the draw stays half control
            controls = (args.per_unit + index % 2) // 2
            picks = control[:controls] + data[: args.per_unit - controls]
            picks += [c for c in control + data if c not in picks][: args.per_unit - len(picks)]
            for path, number, kind, old, new in picks:
                table.write(f"M{next_id:02d}\t{unit}\t{path}\t{number}\t{kind}\t{old.strip()}\t"
                            f"{new.strip()}\t{bench}\t-\n")
                next_id += 1


def prove(work, path):
    file_list = TL_FILELIST if pathlib.Path(path).name.startswith("pyl_tl") else FILELIST
    sources = [line for line in (ROOT / file_list).read_text().split() if not line.startswith("+")]
    script = PROOF_SCRIPT.format(top=pathlib.Path(path).stem, gold=ROOT, gate=work,
                                 gold_files=" ".join(str(ROOT / f) for f in sources),
                                 gate_files=" ".join(str(work / f) for f in sources))
    (work / "equiv.ys").write_text(script)
    if not shutil.which("yosys"):
        return "error", "yosys not found"

    # The limit is on processor time, so a loaded machine does not fail the proof
    cmd = ["bash", "-c", f"ulimit -S -t {PROOF_CPU_LIMIT} && exec yosys -q -l equiv.log -s equiv.ys"]
    try:
        result = subprocess.run(cmd, cwd=work, capture_output=True, text=True, timeout=PROOF_WALL_LIMIT)
    except subprocess.TimeoutExpired:
        return "error", f"equivalence undecided after {PROOF_WALL_LIMIT} s wall clock"
    if result.returncode in (-signal.SIGXCPU, 128 + signal.SIGXCPU):
        return "error", f"equivalence undecided after {PROOF_CPU_LIMIT} s of processor time"
    log = (work / "equiv.log").read_text() if (work / "equiv.log").exists() else ""
    if result.returncode == 0 and "Equivalence successfully proven!" in log:
        return "equivalent", f"(proved by {PROOF_METHOD})"
    return prove_sequential(work, path, sources)


def prove_sequential(work, path, sources):
    """A fault in a reset value leaves a register unpaired, which the inductive
    proof cannot take. The outputs are then compared from reset on by ABC's
    dsec on AIGER netlists of the two modules."""
    top = pathlib.Path(path).stem
    for side, root in (("gold", ROOT), ("gate", work)):
        script = AIGER_SCRIPT.format(root=root, top=top, side=side,
                                     files=" ".join(str(root / f) for f in sources))
        (work / f"{side}.ys").write_text(script)
        cmd = ["bash", "-c", f"ulimit -S -t {PROOF_CPU_LIMIT} && exec yosys -q -l {side}.log -s {side}.ys"]
        result = subprocess.run(cmd, cwd=work, capture_output=True, text=True)
        if result.returncode != 0 or not (work / f"{side}.aig").exists():
            return "error", f"not proved equivalent, see {work.relative_to(ROOT)}/equiv.log and {side}.log"
    if not shutil.which("yosys-abc"):
        return "error", "yosys-abc not found"
    cmd = ["bash", "-c", f"ulimit -S -t {PROOF_CPU_LIMIT} && exec yosys-abc -c 'dsec gold.aig gate.aig'"]
    try:
        result = subprocess.run(cmd, cwd=work, capture_output=True, text=True, timeout=PROOF_WALL_LIMIT)
    except subprocess.TimeoutExpired:
        return "error", f"sequential equivalence undecided after {PROOF_WALL_LIMIT} s wall clock"
    (work / "dsec.log").write_text(result.stdout + result.stderr)
    if "Networks are equivalent" not in result.stdout:
        return "error", f"not proved equivalent, see {work.relative_to(ROOT)}/dsec.log"
    return "equivalent", f"(proved by {SEQUENTIAL_METHOD})"


def run_one(row, args, waived):
    ident, unit, path, number, kind, old, new, bench, test = row
    work = ROOT / "build" / "mutants" / ident
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    shutil.copytree(ROOT / "dv", work / "dv", ignore=shutil.ignore_patterns("__pycache__"))
    shutil.copytree(ROOT / "formal", work / "formal")
    target = work / path
    lines = target.read_text().splitlines(keepends=True)
    index = int(number) - 1
    if index >= len(lines) or lines[index].strip() != old:
        # A line moved by edits above it is found again by its text when unique
        found = [i for i, line in enumerate(lines) if line.strip() == old]
        if len(found) != 1:
            return ident, "gone", "line changed since the draw"
        index = found[0]
    lines[index] = lines[index].replace(old, new, 1)
    target.write_text("".join(lines))
    if ident in waived:
        if waived[ident].startswith(UNPROVED):
            return ident, "waived", waived[ident][len(UNPROVED):].strip()
        return (ident, *prove(work, path))
    cmd = [sys.executable, str(work / "dv" / "scripts" / "run_tests.py"), "--build",
           f"build/mutants/{ident}/build", "--timeout", str(args.timeout), bench]
    if args.build_jobs:
        cmd += ["--jobs", str(args.build_jobs)]
    if test != "-":
        cmd += ["--only", test]
    # The copy's runner resolves paths from the copy's root. Each row builds
    # its bench anew and runs one test, so the compiler's fast setting pays
    env = dict(os.environ, PYL_SIM_OPT="-O0")
    result = subprocess.run(cmd, cwd=work, capture_output=True, text=True, env=env)
    out = result.stdout
    if "no test matched" in out:
        return ident, "error", f"no test {test} in {bench}"
    if "build failed" in out:
        return ident, "error", "build failed"
    if re.search(r"^FAIL .*wall-clock", out, re.M) and not re.search(r"^FAIL (?!.*wall-clock)", out, re.M):
        return ident, "error", "wall-clock limit"
    if result.returncode != 0:
        return ident, "killed", next((l for l in out.splitlines() if l.startswith("FAIL")), "")
    return ident, "survived", ""


def read_waived():
    path = ROOT / "dv" / "mutants_waived.txt"
    waived = {}
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                ident, _, reason = line.partition(" ")
                waived[ident] = reason.strip()
    return waived


def run(args):
    rows = [r for r in read_table() if not args.units or r[1] in args.units]
    if args.only:
        rows = [r for r in rows if r[0] in args.only]
        missing = set(args.only) - {r[0] for r in rows}
        if missing:
            print(f"mutants: no row {' '.join(sorted(missing))}")
            return 1
    waived = read_waived()
    unproved = [ident for ident, reason in waived.items() if reason.startswith(UNPROVED)]
    if len(unproved) > MAX_UNPROVED:
        print(f"mutants: {len(unproved)} rows waived without a proof, at most {MAX_UNPROVED} allowed")
        return 1
    survivors = equivalent = errors = waivers = 0
    with futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for ident, verdict, detail in pool.map(lambda r: run_one(r, args, waived), rows):
            print(f"{ident} {verdict} {detail}".rstrip())
            survivors += verdict == "survived"
            equivalent += verdict == "equivalent"
            waivers += verdict == "waived"
            errors += verdict in ("error", "gone")
    print(f"mutants: {len(rows)} run, {survivors} survived, {equivalent} proved equivalent, "
          f"{waivers} waived without a proof, {errors} not built or not proved")
    return 1 if survivors or errors else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("action", choices=["draw", "run"])
    parser.add_argument("units", nargs="*")
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--per-unit", type=int, default=3)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--build-jobs", type=int, default=0, help="jobs of each row's build and runs")
    parser.add_argument("--only", action="append", default=[], help="run only this row id")
    args = parser.parse_intermixed_args()
    return draw(args) if args.action == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main() or 0)
