#!/usr/bin/env python3
"""One-line RTL faults for mutation testing.

--draw picks lines once with shuf across the named units' files (half of them
control lines) and appends a row per line to dv/mutants.tsv.  --run plants the
rows whose tests share a make target into one copy of the tree under
build/mutants/<target>/, each behind a run-time switch read from a file in
that copy, so that the benches of the target are built once for all of them.
The copy must pass each row's test with every fault off before any row is
run.  A row whose line cannot be switched gets a copy of its own.  A build
error or a wall-clock time-out is not a kill.  --eqy proves a
surviving row's module equivalent to the unchanged one, at default parameters.
--miter proves it equivalent from reset with SymbiYosys, where eqy cannot.
"""

import argparse
import glob
import hashlib
import json
import os
import re
import shutil
import subprocess
import signal
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.abspath(os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
TABLE = os.path.join("dv", "mutants.tsv")
BANNER = ("# Deliberate test bugs: each row is a one-line fault that is planted only in a copy "
          "of rtl/ (scripts/mutants.py --run) to show that its test catches it.")
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "status"]
COPIED = ["Makefile", "mk", "rtl", "dv", "scripts", "syn", "sw"]

SKIP = re.compile(r"^\s*(for\b|//|/\*|\*|`|(input|output|inout|genvar|localparam|parameter|module|"
                  r"endmodule|function|endfunction|task|endtask|generate|endgenerate|endcase|"
                  r"default\s*:\s*;|begin|end|else|\)|\.\w+\s*\())")
DECLARATION = re.compile(r"^\s*(wire|reg|integer)\b[^=]*$")
CONTROL = re.compile(r"\bif\b|\bcase[zx]?\b|\?|state|valid|ready|start|done|busy|count|last|"
                     r"_en\b|\brst\b")
BUILD_ERROR = re.compile(r"Exiting due to \d+ error|: error:|bench build|No rule to make target")
WALL_CLOCK = re.compile(r"wall-clock time-out|exit timeout")


def depth_map(text):
    depth, levels = 0, []
    for ch in text:
        if ch == ")":
            depth -= 1
        levels.append(depth)
        if ch == "(":
            depth += 1
    return levels


def in_width(text, start, end):
    """A select bound or replication count, where a change mostly only moves truncated bits."""
    if text[:start].count("[") > text[:start].count("]"):
        return True
    return re.match(r"[\w\s+\-*]*\)?\s*\{", text[end:]) is not None


def swap_first(text, pairs, nested_only=False):
    """Swap the first operator in pairs, skipping assignment and part-select forms."""
    levels = depth_map(text)
    pattern = re.compile("|".join(re.escape(a) for a, _ in sorted(pairs, key=lambda p: -len(p[0]))))
    table = dict(pairs)
    for match in pattern.finditer(text):
        start, end = match.span()
        token = match.group(0)
        before = text[start - 1] if start else " "
        after = text[end] if end < len(text) else " "
        if nested_only and levels[start] < 1:
            continue
        if token in ("+", "-") and (after in ":+-=" or before in "+-[:'" or in_width(text, start, end)):
            continue
        if token in ("&", "|") and (after == token or before == token or after == "="):
            continue
        if token in ("<", ">") and (after in "<>=" or before in "<>"):
            continue
        if token in ("==", "!=") and (after == "=" or before in "=!<>"):
            continue
        if token in ("<=", ">=") and levels[start] < 1:
            continue
        return text[:start] + table[token] + text[end:]
    return None


def swap_equality(text):
    return swap_first(text, [("==", "!="), ("!=", "==")])


def swap_relation(text):
    return swap_first(text, [("<=", "<"), ("<", "<="), (">=", ">"), (">", ">=")], True)


def swap_arithmetic(text):
    body = text.split("=", 1)
    if len(body) < 2:
        return None
    new = swap_first(body[1], [("+", "-"), ("-", "+")])
    return None if new is None else body[0] + "=" + new


def swap_logic(text):
    new = swap_first(text, [("&&", "||"), ("||", "&&")])
    return new if new is not None else swap_first(text, [("&", "|"), ("|", "&")])


def invert_condition(text):
    match = re.search(r"\bif\s*\(", text)
    if not match:
        return None
    levels = depth_map(text)
    open_at = match.end() - 1
    for index in range(open_at + 1, len(text)):
        if text[index] == ")" and levels[index] == levels[open_at]:
            return text[:open_at + 1] + "!(" + text[open_at + 1:index] + ")" + text[index:]
    return None


def change_constant(text):
    levels = depth_map(text)
    for match in re.finditer(r"(\d+)'([dhb])([0-9a-fA-F_]+)|(?<![\w'\[:])(\d+)(?![\w':\]])", text):
        if in_width(text, match.start(), match.end()):
            continue
        if match.group(4) is not None:
            if text[:match.start()].rstrip().endswith("#") or levels[match.start()] < 0:
                continue
            return text[:match.start()] + str(int(match.group(4)) + 1) + text[match.end():]
        width, base, digits = int(match.group(1)), match.group(2), match.group(3).replace("_", "")
        value = (int(digits, {"d": 10, "h": 16, "b": 2}[base]) + 1) % (1 << width)
        literal = "%d'%s%s" % (width, base, format(value, {"d": "d", "h": "x", "b": "b"}[base]))
        return text[:match.start()] + literal + text[match.end():]
    return None


def drop_reset_assignment(text, lines, index):
    if not re.match(r"^\s*\w+(\[[^\]]*\])?\s*<=", text):
        return None
    indent = len(text) - len(text.lstrip())
    for back in range(index - 1, max(index - 40, -1), -1):
        above = lines[back]
        if not above.strip():
            continue
        if len(above) - len(above.lstrip()) < indent:
            if re.search(r"\bif\s*\(\s*rst\s*\)", above):
                return text[:indent] + "// " + text[indent:]
            return None
    return None


OPERATORS = [
    lambda t, ls, i: swap_equality(t),
    lambda t, ls, i: swap_relation(t),
    lambda t, ls, i: swap_arithmetic(t),
    lambda t, ls, i: swap_logic(t),
    lambda t, ls, i: invert_condition(t),
    lambda t, ls, i: change_constant(t),
    drop_reset_assignment,
]


def mutate(lines, index, rotation):
    """Fault for one line: the first operator that applies, starting at rotation."""
    text = lines[index].rstrip("\n")
    for step in range(len(OPERATORS)):
        new = OPERATORS[(rotation + step) % len(OPERATORS)](text, lines, index)
        if new is not None and new != text:
            return new
    return None


def unit_files(unit):
    found = glob.glob(os.path.join("rtl", "**", unit + ".v"), recursive=True)
    found += glob.glob(os.path.join("rtl", "**", unit + "_*.v"), recursive=True)
    return sorted(set(found))


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        rows = [line.rstrip("\n").split("\t") for line in handle if not line.startswith("#")]
    return [dict(zip(COLUMNS, row)) for row in rows[1:] if row and row[0]]


def random_source(seed):
    path = os.path.join("build", "mutants", "shuf-source-%d.bin" % seed)
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "wb") as handle:
        for block in range(4096):
            handle.write(hashlib.sha256(b"%d:%d" % (seed, block)).digest())
    return path


def shuf(items, count, source):
    if count <= 0 or not items:
        return []
    text = "".join(item + "\n" for item in items)
    out = subprocess.run(["shuf", "-n", str(count), "--random-source=" + source], input=text,
                         capture_output=True, text=True, check=True).stdout
    return out.split()


def draw(args):
    tests = dict(("=" in t and t.split("=", 1)) or ("", t) for t in args.test)
    tests.setdefault("", args.test[-1])
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    pools = {True: [], False: []}
    sources = {}
    for unit in args.units:
        files = unit_files(unit)
        if not files:
            sys.exit("no RTL file for unit %s" % unit)
        for path in files:
            with open(path) as handle:
                sources[path] = (unit, handle.readlines())
            for index, text in enumerate(sources[path][1]):
                if not text.strip() or DECLARATION.match(text):
                    continue
                if SKIP.match(text) and not re.match(r"^\s*(end\s+)?else\s+if\b", text):
                    continue
                if (path, str(index + 1)) in taken:
                    continue
                if mutate(sources[path][1], index, 0) is None:
                    continue
                pools[bool(CONTROL.search(text))].append("%s:%d" % (path, index + 1))

    source = random_source(args.seed)
    control_count = min((args.draw + 1) // 2, len(pools[True]))
    data_count = min(args.draw - control_count, len(pools[False]))
    control_count = min(args.draw - data_count, len(pools[True]))
    picked = shuf(pools[True], control_count, source) + shuf(pools[False], data_count, source)

    new_rows = []
    for spot in picked:
        path, number = spot.rsplit(":", 1)
        unit, lines = sources[path]
        index = int(number) - 1
        rotation = (len(rows) + len(new_rows)) % len(OPERATORS)
        new_rows.append({
            "id": "m%03d" % (len(rows) + len(new_rows) + 1), "unit": unit, "file": path,
            "line": number, "old": lines[index].strip(),
            "new": mutate(lines, index, rotation).strip(), "test": tests.get(unit, tests[""]),
            "status": "drawn",
        })
    write_table(rows + new_rows)
    for row in new_rows:
        print("%s %s:%s  %s  ->  %s" % (row["id"], row["file"], row["line"], row["old"], row["new"]))


def write_table(rows):
    with open(TABLE, "w") as handle:
        handle.write(BANNER + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[c].replace("\t", " ") for c in COLUMNS) + "\n")


# a fault behind a switch: the copy reads the active row number from a file at time zero
SWITCH = "fsl_mutant_id"
SWITCH_DECLARATION = """  // verilator lint_off UNUSEDSIGNAL
  integer fsl_mutant_id;
  integer fsl_mutant_file;
  initial begin
    fsl_mutant_file = $fopen("{path}", "r");
    if (fsl_mutant_file == 0) $fatal(1, "no mutant switch file {path}");
    if ($fscanf(fsl_mutant_file, "%d", fsl_mutant_id) != 1) $fatal(1, "unreadable mutant switch");
    $fclose(fsl_mutant_file);
  end
  // verilator lint_on UNUSEDSIGNAL
"""
CONTINUATION = re.compile(r"^\s*(&&|\|\||[&|^+*?:-])")
IF_HEAD = re.compile(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*)\(")
LABEL = re.compile(r"^(\s*)((?!if\b|else\b|end\b|assign\b|always\b|default\b)[^:;=?()\[\]]+?)\s*:(?!:)(.*)$")


def closing(text, open_at):
    depth = 0
    for index in range(open_at, len(text)):
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if depth == 0:
            return index
    return None


def assignment_at(text):
    """Index of the assignment operator at depth zero, or None."""
    depth = 0
    for index, char in enumerate(text):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif char == "?" and depth == 0:
            return None
        elif char == "=" and depth == 0:
            before = text[index - 1] if index else " "
            after = text[index + 1] if index + 1 < len(text) else " "
            if after == "=" or before in "=!>":
                continue
            return index - 1 if before == "<" else index
    return None


def switch_statement(old, new, ident):
    """One procedural or continuous statement, old and new, as one switched statement."""
    on = "(%s == %d)" % (SWITCH, ident)
    head = re.match(r"^(always\s*@\s*(\(\*\)|\*)\s*)", old)
    prefix = head.group(1) if head and new.startswith(head.group(1)) else ""
    old, new = old[len(prefix):], new[len(prefix):]
    if old.startswith("assign ") or re.match(r"^(wire|reg)\b", old):
        cut_old, cut_new = assignment_at(old), assignment_at(new)
        if cut_old is None or old[:cut_old] != new[:cut_new] or not old.endswith(";"):
            return None
        width = 2 if old[cut_old] == "<" else 1
        rhs_old = old[cut_old + width:-1].strip()
        rhs_new = new[cut_new + width:-1].strip()
        return prefix + "%s %s ? (%s) : (%s);" % (old[:cut_old + width], on, rhs_new, rhs_old)
    if not old.endswith(";") or assignment_at(old) is None:
        return None
    return prefix + "if %s begin %s end else begin %s end" % (on, new, old)


def in_constant_function(lines, index):
    """The line sits in a function that a parameter calls, which a switch cannot enter."""
    for back in range(index, -1, -1):
        if re.match(r"^\s*endfunction\b", lines[back]):
            return False
        found = re.match(r"^\s*function\b.*?(\w+)\s*[;(]", lines[back])
        if found:
            call = re.compile(r"\b(localparam|parameter)\b.*\b%s\s*\(" % found.group(1))
            return any(call.search(line) for line in lines)
    return False


def switched(lines, index, new_line, ident):
    """(first, last, text) replacing lines first..last with the switched fault, or None."""
    if in_constant_function(lines, index):
        return None
    old_line = lines[index].rstrip("\n")
    indent = old_line[:len(old_line) - len(old_line.lstrip())]
    old_text, new_text = old_line.strip(), new_line.strip()
    on = "(%s == %d)" % (SWITCH, ident)

    if new_text == "// " + old_text:
        if not old_text.endswith(";"):
            return None
        return index, index, indent + "if (%s != %d) begin %s end" % (SWITCH, ident, old_text)

    head = IF_HEAD.match(old_text)
    if head and IF_HEAD.match(new_text):
        old_end = closing(old_text, head.end() - 1)
        new_end = closing(new_text, head.end() - 1)
        if old_end is not None and new_end is not None and \
                old_text[old_end:] == new_text[new_end:] and old_text[:head.end()] == new_text[:head.end()]:
            return index, index, indent + "%s%s ? (%s) : (%s)%s" % (
                old_text[:head.end()], on, new_text[head.end():new_end],
                old_text[head.end():old_end], old_text[old_end:])
        return None

    label_old, label_new = LABEL.match(old_text), LABEL.match(new_text)
    if label_old and label_new:
        if label_old.group(3) == label_new.group(3):
            return index, index, indent + "(%s ? (%s) : (%s)):%s" % (
                on, label_new.group(2), label_old.group(2), label_old.group(3))
        if label_old.group(2) != label_new.group(2):
            return None
        body = switch_statement(label_old.group(3).strip(), label_new.group(3).strip(), ident)
        return None if body is None else (index, index, indent + label_old.group(2) + ": " + body)

    # a statement over several lines: continuation lines start with an operator
    first = index
    while first > 0 and CONTINUATION.match(lines[first]):
        first -= 1
    last = index
    while not re.sub(r"//.*", "", lines[last]).rstrip().endswith(";"):
        last += 1
        if last >= len(lines) or last - index > 8:
            return None
    part = lambda text: " ".join(l.strip() for l in text)  # noqa: E731
    old_statement = part(lines[first:last + 1])
    new_statement = part(lines[first:index] + [new_text] + lines[index + 1:last + 1])
    if IF_HEAD.match(old_statement) or LABEL.match(old_statement):
        return None
    first_indent = lines[first][:len(lines[first]) - len(lines[first].lstrip())]
    body = switch_statement(old_statement, new_statement, ident)
    return None if body is None else (first, last, first_indent + body)


def switch_tree(copy, rows):
    """Plant every row it can behind its switch in copy; the rows it could not plant."""
    path = os.path.abspath(os.path.join(copy, "mutant_id.txt"))
    left = []
    by_file = {}
    for row in rows:
        by_file.setdefault(row["file"], []).append(row)
    for name, file_rows in by_file.items():
        target = os.path.join(copy, name)
        with open(target) as handle:
            lines = [line.rstrip("\n") for line in handle]
        planted = []
        for row in sorted(file_rows, key=lambda r: -int(r["line"])):
            index = int(row["line"]) - 1
            if index >= len(lines) or lines[index].strip() != row["old"]:
                left.append(row)
                continue
            change = switched(lines, index, row["new"], int(row["id"][1:]))
            if change is None:
                left.append(row)
                continue
            first, last, text = change
            lines[first:last + 1] = ["// verilator lint_off WIDTH", text, "// verilator lint_on WIDTH"]
            planted.append(first)
        if not planted:
            continue
        module_at = max(i for i, l in enumerate(lines) if re.match(r"^\s*module\b", l)
                        and i < min(planted))
        header_end = next(i for i in range(module_at, len(lines)) if lines[i].strip() == ");")
        lines[header_end + 1:header_end + 1] = SWITCH_DECLARATION.format(path=path).splitlines()
        with open(target, "w") as handle:
            handle.write("\n".join(lines) + "\n")
    return left


def copy_tree(name):
    copy = os.path.join("build", "mutants", name)
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    for item in COPIED:
        if os.path.isdir(item):
            shutil.copytree(item, os.path.join(copy, item))
        elif os.path.exists(item):
            shutil.copy(item, os.path.join(copy, item))
    return copy


def plant(row, suffix=""):
    """Copy of the tree with the row's fault in it, or None when its line is gone."""
    copy = copy_tree(row["id"] + suffix)
    target = os.path.join(copy, row["file"])
    with open(target) as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return None
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(target, "w") as handle:
        handle.writelines(lines)
    return copy


def run_one(row, timeout, cores):
    """Verdict and seconds for one row, run in its own copy of the tree on its share of cores."""
    copy = plant(row)
    if copy is None:
        return "line-gone", 0
    return run_test(copy, row["test"], os.path.join(copy, "mutant.log"), timeout, cores)


def run_test(copy, test, log, timeout, cores):
    """Verdict and seconds of one make command in a copy of the tree."""
    began = time.time()
    with open(log, "w") as handle:
        proc = subprocess.Popen(["make", "-C", copy, "JOBS=%d" % cores] + test.split(),
                                stdout=handle,
                                stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                start_new_session=True)
        try:
            code = proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            code = None
    seconds = int(time.time() - began)
    with open(log, errors="replace") as handle:
        output = handle.read()
    if code is None or WALL_CLOCK.search(output):
        return "timeout", seconds
    if code == 0:
        return "survived", seconds
    return ("no-build" if BUILD_ERROR.search(output) else "killed"), seconds


EQY = """[gold]
read_slang -Wno-range-oob -I {gold}/rtl {gold_files} --top {top}
prep -top {top}
blackbox A:top %n

[gate]
read_slang -Wno-range-oob -I {gate}/rtl {gate_files} --top {top}
prep -top {top}
blackbox A:top %n

[strategy sat]
use sat
depth 4
"""


def prove(args):
    """Equivalence of each row's module with and without its fault, at default parameters."""
    rows = {row["id"]: row for row in read_table()}
    failed = 0
    for ident in args.eqy:
        row = rows[ident]
        copy = plant(row, "-eqy")
        with open(row["file"]) as handle:
            top = re.search(r"^module\s+(\w+)", handle.read(), re.M).group(1)
        files = sorted(glob.glob("rtl/**/*.v", recursive=True))
        config = os.path.join(copy, ident + ".eqy")
        with open(config, "w") as handle:
            handle.write(EQY.format(top=top, gold=ROOT, gate=os.path.abspath(copy),
                                    gold_files=" ".join(os.path.join(ROOT, f) for f in files),
                                    gate_files=" ".join(os.path.abspath(os.path.join(copy, f))
                                                        for f in files)))
        code = subprocess.run(["eqy", "-j", "2", "-f", "-d", os.path.join(copy, "eqy"), config],
                              stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT).returncode
        print("%s %s" % (ident, "equivalent" if code == 0 else "not proved (eqy exit %d)" % code))
        failed += code != 0
    return 1 if failed else 0


# per row: module under proof when it is not the row's own, outputs compared only while
# their valid is high (every reader samples them only then), and assumptions on the
# inputs from the unit's own checker, written on the miter's ports
MITERS = {
    "m004": {"top": "fsl_path", "hold": {"sel_live": "sel_valid"}},
    "m006": {"top": "fsl_path"},
    "m015": {"assume": ["!start || !gold_busy"]},
    "m026": {},
    "m034": {"hold": {"rd_addr": "rd_en"}},
}

# RAM wrappers are cut at their ports: both copies get the same read data, and the
# requests of the two copies must match whenever the RAM would act on them
RAM_HOLD = {"we": "ce", "addr": "ce", "wdata": "we", "raddr": "re", "waddr": "we"}

MITER_READ = """read_slang -Wno-range-oob -I {tree}/rtl {files} {stubs} --top {top}{params}
hierarchy -top {top}
proc
flatten
expose -evert {top}/t:fsl_ram_*
rename -top {name}
hierarchy -top {name}
"""

SBY = """[options]
mode prove
timeout {timeout}

[engines]
{engine}

[script]
{gold}design -stash gold
{gate}design -copy-from gold -as gold gold
read_verilog -formal {wrapper}
prep -top miter
flatten
memory_map
techmap
opt -fast
setundef -zero -init
"""


def design_files(tree):
    return " ".join(os.path.join(tree, f) for f in sorted(glob.glob("rtl/**/*.v", recursive=True))
                    if not os.path.basename(f).startswith("fsl_ram_"))


def ram_stubs(copy):
    """Blackbox declarations of the RAM wrappers, from their own port lists."""
    paths = []
    for source in sorted(glob.glob("rtl/common/fsl_ram_*.v")):
        with open(source) as handle:
            text = handle.read()
        paths.append(os.path.abspath(os.path.join(copy, os.path.basename(source))))
        with open(paths[-1], "w") as handle:
            handle.write("(* blackbox *)\n" + text[:text.index(");") + 2] + "\nendmodule\n")
    return " ".join(paths)


def ports(tree, top, params, stubs, out):
    """Direction and width of each port of the elaborated top."""
    script = MITER_READ.format(tree=tree, files=design_files(tree), stubs=stubs, top=top,
                               params=params, name=top)
    subprocess.run(["yosys", "-q", "-p", script + "write_json " + out], check=True,
                   stdout=subprocess.DEVNULL)
    with open(out) as handle:
        module = json.load(handle)["modules"][top]
    return [(name, port["direction"], len(port["bits"])) for name, port in module["ports"].items()]


def escaped(name):
    return name if re.match(r"^[A-Za-z_]\w*$", name) else "\\" + name + " "


def local(copy, name):
    return copy + "_" + re.sub(r"\W", "_", name)


def wrapper(spec, port_list):
    """Both copies on the same inputs, reset in the first cycle, outputs compared after it."""
    lines = ["module miter ("]
    inputs = [(n, w) for n, d, w in port_list if d == "input"]
    outputs = [(n, w) for n, d, w in port_list if d == "output"]
    lines.append(",\n".join("    input [%d:0] %s" % (w - 1, escaped(n)) for n, w in inputs))
    lines.append(");")
    for n, w in outputs:
        lines.append("  wire [%d:0] %s;" % (w - 1, local("gold", n)))
        lines.append("  wire [%d:0] %s;" % (w - 1, local("gate", n)))
    for copy in ("gold", "gate"):
        pins = [".%s(%s)" % (escaped(n), escaped(n)) for n, w in inputs]
        pins += [".%s(%s)" % (escaped(n), local(copy, n)) for n, w in outputs]
        lines.append("  %s %s (\n      %s\n  );" % (copy, copy, ",\n      ".join(pins)))
    lines.append("  reg init = 1'b1;")
    lines.append("  always @(posedge clk) init <= 1'b0;")
    lines.append("  always @* begin")
    lines.append("    if (init) assume (rst);")
    for text in spec.get("assume", []):
        lines.append("    if (!rst) assume (%s);" % text)
    lines.append("    if (!init) begin")
    for n, w in outputs:
        valid = spec.get("hold", {}).get(n)
        ram, _, pin = n.rpartition(".")
        if ram and ram + "." + RAM_HOLD.get(pin, "") in dict(outputs):
            valid = ram + "." + RAM_HOLD[pin]
        guard = "!%s || " % local("gold", valid) if valid else ""
        lines.append("      assert (%s(%s == %s));" % (guard, local("gold", n), local("gate", n)))
    lines.append("    end")
    lines.append("  end")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def miter(args):
    """Sequential equivalence from reset of each row's module with and without its fault."""
    rows = {row["id"]: row for row in read_table()}
    failed = 0
    for ident in args.miter:
        row, spec = rows[ident], MITERS.get(ident, {})
        copy = plant(row, "-miter")
        if copy is None:
            print("%s FAIL line gone" % ident)
            failed += 1
            continue
        with open(row["file"]) as handle:
            top = spec.get("top") or re.search(r"^module\s+(\w+)", handle.read(), re.M).group(1)
        params = "".join(" -G " + p for p in args.param)
        stubs = ram_stubs(copy)
        trees = {"gold": ROOT, "gate": os.path.abspath(copy)}
        reads = dict((name, MITER_READ.format(
            tree=tree, top=top, params=params, name=name, stubs=stubs,
            files=design_files(tree))) for name, tree in trees.items())
        path = os.path.join(copy, "miter.sv")
        with open(path, "w") as handle:
            handle.write(wrapper(spec, ports(ROOT, top, params, stubs,
                                             os.path.join(copy, "ports.json"))))
        config = os.path.join(copy, ident + ".sby")
        with open(config, "w") as handle:
            handle.write(SBY.format(timeout=args.timeout or 900, engine=args.engine,
                                    gold=reads["gold"], gate=reads["gate"],
                                    wrapper=os.path.abspath(path)))
        began = time.time()
        subprocess.run(["sby", "-f", "-d", os.path.join(copy, "sby"), config],
                       stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT)
        seconds = int(time.time() - began)
        try:
            with open(os.path.join(copy, "sby", "status")) as handle:
                status = handle.read().split()[0]
        except (OSError, IndexError):
            status = "ERROR"
        setting = "%s%s" % (top, "".join(" " + p for p in args.param))
        print("%s %s %s (%s) %ds" % (ident, "PASS" if status == "PASS" else "FAIL " + status,
                                     setting, args.engine, seconds), flush=True)
        failed += status != "PASS"
    return 1 if failed else 0


def run(args):
    rows = {row["id"]: row for row in read_table()}
    missing = [ident for ident in args.run if ident not in rows]
    if missing:
        sys.exit("no mutant %s in %s" % (" ".join(missing), TABLE))
    lock = threading.Lock()
    verdicts = {}
    timeout = args.timeout or 3600

    # rows of one make target share a switched copy, in the order given
    groups = {}
    for ident in args.run:
        groups.setdefault(rows[ident]["test"].split()[0], []).append(ident)
    tasks = [("group", target, idents) for target, idents in groups.items()]

    # every group may use every core: the small groups end early, and the largest bench
    # then builds on all of them
    cores = len(os.sched_getaffinity(0))

    def record(ident, verdict, seconds):
        with lock:
            verdicts[ident] = verdict
            print("%s %s %ds" % (ident, verdict, seconds), flush=True)
            with open(os.path.join("build", "mutants", "times.tsv"), "a") as handle:
                handle.write("%s\t%s\t%d\n" % (ident, verdict, seconds))
            if args.update:
                table = read_table()
                for row in table:
                    if row["id"] == ident:
                        row["status"] = verdict
                write_table(table)

    def group(task):
        _, target, idents = task
        copy = copy_tree(target)
        alone = switch_tree(copy, [rows[i] for i in idents])
        switched_ids = [i for i in idents if rows[i] not in alone]
        switch_file = os.path.join(copy, "mutant_id.txt")
        with open(switch_file, "w") as handle:
            handle.write("0\n")
        for test in sorted(set(rows[i]["test"] for i in switched_ids)):
            log = os.path.join(copy, "baseline-%s.log" % re.sub(r"\W+", "_", test)[-60:])
            verdict, seconds = run_test(copy, test, log, timeout, cores)
            with lock:
                print("%s baseline (every fault off) %s: %s %ds" % (
                    target, test, "pass" if verdict == "survived" else verdict, seconds), flush=True)
            # a copy that does not build with its switches falls back to a copy per row; a
            # test that fails with every fault off decides nothing
            if verdict != "survived":
                failing = [i for i in switched_ids if rows[i]["test"] == test]
                switched_ids = [i for i in switched_ids if rows[i]["test"] != test]
                if verdict == "no-build":
                    alone += [rows[i] for i in failing]
                else:
                    for ident in failing:
                        record(ident, "baseline-" + verdict, 0)
        for ident in switched_ids:
            with open(switch_file, "w") as handle:
                handle.write("%d\n" % int(ident[1:]))
            record(ident, *run_test(copy, rows[ident]["test"], os.path.join(copy, ident + ".log"),
                                    timeout, cores))
        for row in alone:
            with lock:
                print("%s runs in a copy of its own" % row["id"], flush=True)
            record(row["id"], *run_one(row, timeout, cores))

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        list(pool.map(group, tasks))
    wrong = [i for i in args.run if args.expect and verdicts[i] != args.expect]
    if wrong:
        print("FAIL mutants: not %s: %s" % (args.expect, " ".join(wrong)))
        return 1
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--draw", type=int, help="number of lines to draw")
    parser.add_argument("--units", nargs="+", default=[], help="units to draw from, e.g. fsl_path")
    parser.add_argument("--test", nargs="+", help="make target of the drawn rows, or UNIT=TARGET")
    parser.add_argument("--seed", type=int, default=1, help="seed of shuf's random source")
    parser.add_argument("--run", nargs="+", help="mutant ids to apply and run")
    parser.add_argument("--timeout", type=int, help="seconds per mutant run (3600) or proof (900)")
    parser.add_argument("--update", action="store_true", help="write run results to the table")
    parser.add_argument("--eqy", nargs="+", help="mutant ids to prove equivalent with eqy")
    parser.add_argument("--miter", nargs="+", help="mutant ids to prove equivalent from reset")
    parser.add_argument("--engine", default="abc scorr; pdr", help="engine of the miter proof")
    parser.add_argument("--param", nargs="+", default=[], help="parameter of the miter, NAME=VALUE")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)),
                        help="mutants run at the same time (default: the usable cores)")
    parser.add_argument("--expect", help="fail unless every run row ends with this verdict")
    args = parser.parse_args()
    os.chdir(ROOT)
    if args.draw:
        if not args.units or not args.test:
            sys.exit("--draw needs --units and --test")
        draw(args)
    elif args.run:
        return run(args)
    elif args.eqy:
        return prove(args)
    elif args.miter:
        return miter(args)
    else:
        parser.print_help()
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
