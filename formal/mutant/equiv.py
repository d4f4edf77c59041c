#!/usr/bin/env python3
"""Equivalence proofs of mutant rows"""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "scripts"))
sys.path.insert(0, os.path.join(ROOT, "formal"))

from mutants import TABLE, locate  # noqa: E402
from sva_single import rewrite  # noqa: E402

# Each row: the unit read as top, its sources in order, the registers that the mutant
# changes on purpose, which are left unmatched so that only the unit's outputs and its other
# registers must agree, and the submodules that the mutant leaves alone. Those are read as
# black boxes in both copies, so a pair is equal once its inputs are.
ROWS = {
    "M18": ("jpm_lane_rx", ["rtl/pkg/jpm_pkg.sv", "rtl/link/jpm_lane_pkg.sv",
                            "rtl/link/jpm_lane_rx.sv"], [], []),
    "M29": ("jpm_lane", ["rtl/pkg/jpm_pkg.sv", "rtl/link/jpm_lane_pkg.sv", "rtl/link/jpm_lane_rx.sv",
                         "rtl/link/jpm_lane_tx.sv", "rtl/link/jpm_lane.sv"],
            ["go_armed_r", "go_armed_nxt"], ["jpm_lane_rx", "jpm_lane_tx"]),
    "M20": ("jpm_mem_arb", ["rtl/pkg/jpm_pkg.sv", "rtl/core/jpm_mem_pkg.sv", "rtl/core/jpm_mem_arb.sv"],
            [], []),
    "M21": ("jpm_scrub_wbq", ["rtl/pkg/jpm_pkg.sv", "rtl/core/jpm_mem_pkg.sv",
                              "rtl/core/jpm_scrub_wbq.sv"], [], []),
    "M14": ("jpm_trk_share", ["rtl/pkg/jpm_pkg.sv", "rtl/core/jpm_trk_share.sv"], [], []),
    "M40": ("jpm_dec", ["rtl/pkg/jpm_pkg.sv", "rtl/common/jpm_secded_enc.sv",
                        "rtl/common/jpm_secded_dec.sv", "rtl/common/jpm_ram_1rw.sv",
                        "rtl/common/jpm_fifo.sv", "rtl/core/jpm_dec_host.sv", "rtl/core/jpm_dec.sv"],
            [], ["jpm_dec_host"]),
}

# Reduced sizes for units too large to compare as built. A row is proved at such a size only
# where its line does not depend on the reduced parameters.
PARAMETERS = {
    "M40": "-G EXTENTS=4 -G SHARED_ENTRIES=4 -G EXTENT_LOG2=8 -G DEVICE_LOG2=10 ",
}

SCRIPT = """\
read_slang --top {top} {parameters}{boxes}{gold}
prep -flatten -top {top}
chformal -remove
memory_map
opt_clean
rename {top} gold
design -stash gold
read_slang --top {top} {parameters}{boxes}{gate}
prep -flatten -top {top}
chformal -remove
memory_map
opt_clean
rename {top} gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make {blacklist}gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple
equiv_induct -seq 2 equiv/*{unboxed}
equiv_status -assert
"""


def onehot(text):
    """Spell out $onehot0 of a plain name, which the proof front end does not take."""
    return re.sub(r"\$onehot0\(([A-Za-z_][\w.\[\]]*)\)", r"(((\1) & ((\1) - 1'b1)) == '0)", text)


def load_row(row_id):
    with open(TABLE, encoding="utf-8") as handle:
        rows = list(csv.DictReader(line for line in handle if not line.startswith("#")))
    for row in rows:
        if row["id"] == row_id:
            return row
    sys.exit(f"equiv: no row {row_id} in the mutant table")


# Copy the sources twice, apply the row to the second copy, and cut the assertions that
# the proof front end cannot read
def prepare(row_id, folder):
    row = load_row(row_id)
    top, sources, blacklist, boxes = ROWS[row_id]
    if row["file"] not in sources:
        sys.exit(f"equiv: {row_id} changes {row['file']}, which the proof does not read")
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    gold, gate = [], []
    for source in sources:
        with open(os.path.join(ROOT, source), encoding="utf-8") as handle:
            text = handle.read()
        name = os.path.basename(source)
        mutant = text
        if source == row["file"]:
            lines = text.split("\n")
            index = locate(lines, row)
            if index is None:
                sys.exit(f"equiv: {row_id}: old text not found near line {row['line']}")
            lines[index] = lines[index].replace(row["old"], row["new"], 1)
            mutant = "\n".join(lines)
            print(f"equiv: {row_id} applied at {source} line {index + 1}")
            if mutant == text:
                sys.exit(f"equiv: {row_id} left the file unchanged")
        for kind, body, names in (("gold", text, gold), ("gate", mutant, gate)):
            path = os.path.join(folder, f"{kind}_{name}")
            with open(path, "w", encoding="utf-8") as handle:
                handle.write(onehot(rewrite(body, f"{kind}_{name}")))
            names.append(os.path.basename(path))
    blacklist_option = ""
    if blacklist:
        with open(os.path.join(folder, "blacklist.txt"), "w", encoding="utf-8") as handle:
            handle.write("\n".join(blacklist) + "\n")
        blacklist_option = "-blacklist blacklist.txt "
    box_options = "".join(f"--blackboxed-module {box} " for box in boxes)
    unboxed = "".join(f" equiv/t:{box} %d" for box in boxes)
    with open(os.path.join(folder, "equiv.ys"), "w", encoding="utf-8") as handle:
        handle.write(SCRIPT.format(top=top, gold=" ".join(gold), gate=" ".join(gate),
                                   blacklist=blacklist_option, boxes=box_options,
                                   unboxed=unboxed, parameters=PARAMETERS.get(row_id, "")))


# Pass only on the closing line of a complete proof, never on the exit code alone
def run(row_id, folder, yosys):
    start = time.time()
    result = subprocess.run([yosys, "-ql", "equiv.log", "equiv.ys"], cwd=folder,
                            stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT, check=False)
    with open(os.path.join(folder, "equiv.log"), encoding="utf-8", errors="replace") as handle:
        log = handle.read()
    proved = result.returncode == 0 and "Equivalence successfully proven!" in log
    for line in log.splitlines():
        if "are proven and" in line:
            print(f"equiv: {row_id}: {line.strip()}")
    print(f"equiv: {row_id} {'PROVED' if proved else 'NOT PROVED'} in {time.time() - start:.0f} s")
    return proved


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("rows", nargs="*", default=sorted(ROWS))
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "formal", "equiv"))
    parser.add_argument("--yosys", default=os.environ.get("YOSYS", "yosys"))
    args = parser.parse_args()
    failed = []
    for row_id in args.rows:
        if row_id not in ROWS:
            sys.exit(f"equiv: no proof set up for {row_id}")
        folder = os.path.join(args.build, row_id)
        prepare(row_id, folder)
        if not run(row_id, folder, args.yosys):
            failed.append(row_id)
    if failed:
        print(f"equiv: not proved: {' '.join(failed)}")
        sys.exit(1)
    print("equiv: every row proved equivalent")


if __name__ == "__main__":
    main()
