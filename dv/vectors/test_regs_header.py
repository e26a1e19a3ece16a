"""sw/ht_regs.h against the register map, job staging and record tables of doc/interface.rst.

The header is compiled with the host C compiler and every macro is evaluated, so a field is judged
by the bits the macro really reads or writes. Every macro of the header must be covered here.
"""

import re
import shutil
import subprocess
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
DOC = ROOT / "doc" / "interface.rst"
HEADER = ROOT / "sw" / "ht_regs.h"


def list_tables(text):
    """Every list-table of an rst file as a list of rows, each a list of cell strings."""
    tables = []
    rows = None
    for line in text.splitlines():
        if line.strip().startswith(".. list-table::"):
            rows = []
            tables.append(rows)
            continue
        if rows is None:
            continue
        if line and not line.startswith(" "):
            rows = None
            continue
        row_start = re.match(r"^\s+\* - ?(.*)$", line)
        cell_start = re.match(r"^\s+- ?(.*)$", line)
        if row_start:
            rows.append([row_start.group(1).strip()])
        elif cell_start and rows:
            rows[-1].append(cell_start.group(1).strip())
        elif line.strip() and rows and not line.strip().startswith(":"):
            rows[-1][-1] = (rows[-1][-1] + " " + line.strip()).strip()
    return [t for t in tables if t]


def table_with_header(tables, header):
    found = [t for t in tables if t[0] == header]
    assert len(found) == 1, f"doc/interface.rst has {len(found)} tables headed {header}"
    return found[0][1:]


def plain(text):
    return text.replace("``", "").strip()


def number(text):
    text = plain(text).replace(",", "")
    return int(text, 16) if text.lower().startswith("0x") else int(text)


def fields(text):
    """[hi:lo] or [bit] followed by its description, in the order of the cell."""
    out = []
    for m in re.finditer(r"\[(\d+)(?::(\d+))?\]\s*([^\[]*)", plain(text)):
        hi = int(m.group(1))
        lo = int(m.group(2)) if m.group(2) else hi
        out.append((hi, lo, m.group(3).strip(" ,")))
    return out


def field(text, keyword):
    hits = [(hi, lo) for hi, lo, what in fields(text) if keyword in what]
    assert len(hits) == 1, f"field '{keyword}' found {len(hits)} times in '{text}'"
    return hits[0]


def field_named(text, name):
    """The field whose description starts with name."""
    hits = [(hi, lo) for hi, lo, what in fields(text) if what.startswith(name)]
    assert len(hits) == 1, f"field '{name}' found {len(hits)} times in '{text}'"
    return hits[0]


def mask(hi, lo):
    return ((1 << (hi - lo + 1)) - 1) << lo


@pytest.fixture(scope="module")
def doc():
    tables = list_tables(DOC.read_text())
    regs = {}
    window = None
    for offset, name, access, reset, what in table_with_header(
        tables, ["Offset", "Name", "Access", "Reset", "Fields"]
    ):
        name = plain(name)
        if "to" in offset:
            window = (name, [number(x) for x in offset.split("to")], access)
            continue
        regs[name] = {"offset": number(offset), "access": access, "reset": reset, "fields": what}
    words = {}
    for word, name, what, _ in table_with_header(tables, ["Word", "Name", "Fields", "Required"]):
        span = [int(x) for x in word.split("to")]
        words[plain(name)] = {"words": span, "fields": what}
    record = {}
    for bits, name, _ in table_with_header(tables, ["Bits", "Field", "Meaning"]):
        hi, lo = ([int(x) for x in bits.split(":")] + [None])[:2]
        record[name] = (hi, hi if lo is None else lo)
    status = {}
    for code, name, _ in table_with_header(tables, ["Code", "Status", "Meaning"]):
        status[name] = int(code)
    constants = {}
    for name, value, _ in table_with_header(tables, ["Constant", "Value", "Meaning"]):
        constants[plain(name)] = plain(value)
    return {
        "regs": regs,
        "window": window,
        "words": words,
        "record": record,
        "status": status,
        "constants": constants,
        "text": " ".join(plain(DOC.read_text()).split()),
    }


def header_macros():
    names = []
    for line in HEADER.read_text().splitlines():
        m = re.match(r"#define\s+(HT_[A-Z0-9_]+)", line)
        if m and m.group(1) != "HT_REGS_H":
            names.append(m.group(1))
    enums = re.findall(r"\b(HT_ST_[A-Z_]+)\s*=", HEADER.read_text())
    return names, enums


class Header:
    """Values of C expressions over the header, from one compiled program."""

    def __init__(self, tmp_path):
        self.exprs = []
        self.tmp_path = tmp_path
        self.values = None

    def want(self, expr):
        if expr not in self.exprs:
            self.exprs.append(expr)

    def run(self):
        compiler = shutil.which("cc") or shutil.which("gcc")
        assert compiler, "no C compiler found to evaluate sw/ht_regs.h"
        lines = ["#include <stdio.h>", f'#include "{HEADER}"', "int main(void) {"]
        for i, expr in enumerate(self.exprs):
            lines.append(f'  printf("%d %llu\\n", {i}, (unsigned long long)({expr}));')
        lines += ["  return 0;", "}"]
        source = self.tmp_path / "regs.c"
        source.write_text("\n".join(lines) + "\n")
        binary = self.tmp_path / "regs"
        subprocess.run(
            [compiler, "-std=c99", "-Wall", "-Werror", "-o", str(binary), str(source)],
            check=True,
            capture_output=True,
            text=True,
        )
        out = subprocess.run([str(binary)], check=True, capture_output=True, text=True).stdout
        self.values = {}
        for line in out.splitlines():
            index, value = line.split()
            self.values[self.exprs[int(index)]] = int(value)
        assert len(self.values) == len(self.exprs), "the header program printed too few values"

    def __getitem__(self, expr):
        return self.values[expr]


def test_header_matches_interface(doc, tmp_path):
    hdr = Header(tmp_path)
    checked = set()
    checks = []

    def check(macro, expr, expected, what):
        hdr.want(expr)
        checked.add(macro)
        checks.append((expr, expected, what))

    # offsets of every register of the map
    for name, reg in doc["regs"].items():
        check(f"HT_{name}", f"HT_{name}", reg["offset"], f"offset of {name}")

    # the ID value, the only reset value the header carries
    check("HT_ID_VALUE", "HT_ID_VALUE", number(doc["regs"]["ID"]["reset"]), "reset value of ID")

    # staging window
    name, (first, last), _ = doc["window"]
    assert name == "JOB"
    check("HT_JOB_BASE", "HT_JOB_BASE", first, "staging window base")
    check("HT_JOB", "HT_JOB(63)", last, "offset of staging word 63")
    for w in range(64):
        check("HT_JOB", f"HT_JOB({w})", first + 4 * w, f"offset of staging word {w}")

    # register fields
    status = doc["regs"]["STATUS"]["fields"]
    hi, lo = field(status, "jobs queued or running")
    check("HT_STATUS_JOBS_MASK", "HT_STATUS_JOBS_MASK", mask(hi, lo), "STATUS job count")
    check("HT_STATUS_RUNNING", "HT_STATUS_RUNNING", mask(*field(status, "has started and is not done")), "STATUS running")
    check(
        "HT_STATUS_RING_WAIT",
        "HT_STATUS_RING_WAIT",
        mask(*field(status, "waits for ring room")),
        "STATUS ring wait",
    )
    for reg in ("IRQ_STATUS", "IRQ_ENABLE"):
        for bit in ("DONE", "ERROR"):
            check(f"HT_IRQ_{bit}", f"HT_IRQ_{bit}", mask(*field(doc["regs"][reg]["fields"], bit)), f"{reg} {bit}")
    size = doc["regs"]["RING_SIZE"]["fields"]
    hi, lo = field(size, "ring size in records")
    largest = int(re.search(r"1 to (\d+)", plain(size).replace(",", "")).group(1))
    assert largest <= mask(hi, lo) >> lo
    check("HT_RING_SIZE_MAX", "HT_RING_SIZE_MAX", largest, "largest ring size")
    ring_lo = doc["regs"]["RING_BASE_LO"]["fields"]
    check("HT_RING_BASE_LO_MASK", "HT_RING_BASE_LO_MASK", mask(*field(ring_lo, "ring base bits 31:4")),
          "RING_BASE_LO base bits")
    ring_hi = doc["regs"]["RING_BASE_HI"]["fields"]
    check("HT_RING_BASE_HI_MASK", "HT_RING_BASE_HI_MASK", mask(*field(ring_hi, "ring base bits 39:32")),
          "RING_BASE_HI base bits")
    for reg, words in (("RING_WR", "write index"), ("RING_RD", "read index"), ("RING_RSV", "reserve index")):
        check("HT_RING_IDX_MASK", "HT_RING_IDX_MASK", mask(*field(doc["regs"][reg]["fields"], words)),
              f"{reg} index bits")
    record_bytes = int(re.search(r"one record of (\d+) bytes", doc["text"]).group(1))
    check("HT_RECORD_BYTES", "HT_RECORD_BYTES", record_bytes, "record size")

    # staging words
    words = doc["words"]
    for name in ("JOB_LLR_LO", "JOB_LLR_HI", "JOB_SIZE", "JOB_RNTI01", "JOB_RNTI23"):
        check(f"HT_{name}", f"HT_{name}", words[name]["words"][0], f"index of {name}")
    llr_lo = plain(words["JOB_LLR_LO"]["fields"])
    align = re.search(r"bits (\d+):(\d+) must be zero", llr_lo)
    check("HT_JOB_LLR_LO_ALIGN_MASK", "HT_JOB_LLR_LO_ALIGN_MASK", mask(int(align.group(1)), int(align.group(2))),
          "LLR base bits that must be zero")
    check("HT_JOB_LLR_HI_MASK", "HT_JOB_LLR_HI_MASK", mask(*field(words["JOB_LLR_HI"]["fields"], "LLR base bits 39:32")),
          "JOB_LLR_HI base bits")
    line_first, line_last = words["JOB_LINE"]["words"]
    for s in (0, 1):
        for g in range(5):
            index = line_first + 5 * s + g
            assert index <= line_last
            check("HT_JOB_LINE", f"HT_JOB_LINE({s}, {g})", index, f"line word s {s} g {g}")
    cand_first, cand_last = words["JOB_CAND"]["words"]
    for i in range(cand_last - cand_first + 1):
        check("HT_JOB_CAND", f"HT_JOB_CAND({i})", cand_first + i, f"candidate word {i}")
    size_fields = words["JOB_SIZE"]["fields"]
    count_field = field(size_fields, "candidate count")
    rnti_field = field(size_fields, "RNTI count")
    cand_max = int(re.search(r"candidate count, 1 to (\d+)", plain(size_fields)).group(1))
    rnti_max = int(re.search(r"RNTI count, 1 to (\d+)", plain(size_fields)).group(1))
    check("HT_JOB_CAND_MAX", "HT_JOB_CAND_MAX", cand_max, "largest candidate count")
    check("HT_JOB_RNTI_MAX", "HT_JOB_RNTI_MAX", rnti_max, "largest RNTI count")
    assert cand_last - cand_first + 1 == cand_max

    # packing macros: each argument alone at all ones lands exactly on its field, and 1 on its
    # lowest bit
    ones = "0xFFFFFFFFu"
    packers = [
        ("HT_JOB_SIZE_WORD", ["cands", "rntis"], [count_field, rnti_field]),
        (
            "HT_JOB_LINE_WORD",
            ["offset", "rerun", "slope"],
            [
                field_named(words["JOB_LINE"]["fields"], "offset"),
                field_named(words["JOB_LINE"]["fields"], "rerun offset"),
                field_named(words["JOB_LINE"]["fields"], "slope"),
            ],
        ),
        (
            "HT_JOB_CAND_WORD",
            ["first_cce", "level", "a"],
            [
                field(words["JOB_CAND"]["fields"], "first CCE"),
                field(words["JOB_CAND"]["fields"], "aggregation level"),
                field(words["JOB_CAND"]["fields"], "payload size"),
            ],
        ),
    ]
    for macro, args, places in packers:
        for i, (hi, lo) in enumerate(places):
            full = ", ".join(ones if j == i else "0" for j in range(len(args)))
            unit = ", ".join("1" if j == i else "0" for j in range(len(args)))
            check(macro, f"{macro}({full})", mask(hi, lo), f"{macro} {args[i]} field")
            check(macro, f"{macro}({unit})", 1 << lo, f"{macro} {args[i]} lowest bit")
    off = re.search(r"(0x[0-9A-Fa-f]{8}) turns the metric test off", doc["text"])
    assert off, "no line word that turns the metric test off in doc/interface.rst"
    check("HT_JOB_LINE_OFF", "HT_JOB_LINE_OFF", int(off.group(1), 16), "line word that turns the test off")
    check("HT_JOB_LINE_OPEN", "HT_JOB_LINE_OPEN", number(doc["constants"]["LINE_OPEN"]), "open offset")
    check("HT_JOB_LINE_RERUN_UNIT", "HT_JOB_LINE_RERUN_UNIT", number(doc["constants"]["RERUN_UNIT"]),
          "rerun offset unit")

    # record word 0 fields, and the duplicate reference in word 1
    rec = doc["record"]
    extractors = [
        ("HT_REC_STATUS", rec["status"]),
        ("HT_REC_RERUN", rec["rerun"]),
        ("HT_REC_ABORT", rec["abort"]),
        ("HT_REC_RNTI_IDX", rec["RNTI index"]),
        ("HT_REC_CAND", rec["candidate"]),
        ("HT_REC_METRIC", rec["metric"]),
    ]
    dup = re.search(r"duplicate: bits (\d+):(\d+) name the earlier candidate", doc["text"])
    assert dup, "no duplicate reference in the record table"
    payload_lo = rec["payload"][1]
    assert payload_lo == 32
    extractors.append(("HT_REC_DUP_OF", (int(dup.group(1)) - 32, int(dup.group(2)) - 32)))
    for macro, (hi, lo) in extractors:
        width_mask = (1 << (hi - lo + 1)) - 1
        check(macro, f"{macro}({ones})", width_mask, f"{macro} width")
        for b in range(32):
            expected = 1 << (b - lo) if lo <= b <= hi else 0
            check(macro, f"{macro}(1u << {b})", expected, f"{macro} on bit {b}")

    # status codes
    names = {
        "not found": "HT_ST_NOT_FOUND",
        "found": "HT_ST_FOUND",
        "duplicate": "HT_ST_DUPLICATE",
        "bus error": "HT_ST_BUS_ERROR",
        "config error": "HT_ST_CONFIG_ERROR",
    }
    assert set(names) == set(doc["status"]), f"status codes of the document: {sorted(doc['status'])}"
    for what, enum in names.items():
        check(enum, enum, doc["status"][what], f"status code {what}")

    hdr.run()
    wrong = [
        f"{what}: {expr} is {hdr[expr]:#x}, doc/interface.rst gives {expected:#x}"
        for expr, expected, what in checks
        if hdr[expr] != expected
    ]
    assert not wrong, "\n".join(wrong)

    # no macro of the header goes unchecked, and no register of the map lacks its offset
    macros, enums = header_macros()
    unchecked = sorted(set(macros + enums) - checked)
    assert not unchecked, f"macros of sw/ht_regs.h with no check: {unchecked}"
