#!/usr/bin/env python3
"""Draws one-line RTL mutants into dv/mutants/mutants.tsv and runs them against their tests."""
import argparse
import concurrent.futures
import glob
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import time

TABLE = "dv/mutants/mutants.tsv"
UNITS = "dv/mutants/units.txt"
JOINED = "dv/mutants/joined.txt"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "operator", "class", "test", "status",
           "waiver"]
TABLE_HEADER = (
    "# Deliberate test bugs. Each row is one fault that is applied to a copy of the\n"
    "# repository by scripts/mutants.py, never to the design itself.\n"
)
MAX_WAIVERS = 2
EQUIVALENT = "proved equivalent by eqy"
EQY_FOLDER = "dv/mutants/eqy"

TOKEN = re.compile(
    r"\s+|//.*|\d+'[sS]?[bBoOdDhH][0-9a-fA-F_xXzZ?]+|'[sS]?[bBoOdDhH][0-9a-fA-F_xXzZ?]+|'[01xXzZ]"
    r"|\d[\d_]*|[A-Za-z_$][\w$]*|`\w+|\"[^\"]*\"|<<<|>>>|===|!==|<=|>=|==|!=|&&|\|\||<<|>>"
    r"|\+:|-:|\+\+|--|::|\S"
)
DECLARATION = re.compile(
    r"^(module|endmodule|input|output|inout|logic|wire|reg|bit|int|integer|genvar|parameter"
    r"|localparam|typedef|import|package|endpackage|function|endfunction|task|endtask|generate"
    r"|endgenerate|struct|enum|union|always_ff|always_comb|always_latch|always|initial|final"
    r"|case|unique|priority|endcase|begin|end|else|for)\b"
)
ASSERTION = re.compile(r"\b(assert|assume|cover|property|endproperty|sequence|endsequence|disable)\b"
                       r"|\$(error|fatal|warning|info|display|write|stop|finish)\b")
CONTROL_NAME = re.compile(
    r"(state|valid|vld|enable|_en$|^en_|strobe|stb|start|done|busy|ready|req|ack|count|cnt|ptr"
    r"|idx|index|last|first|sel|swap|bank|mode|err|flag|irq|abort|arm|drain|pending|timeout|hit"
    r"|wr_|rd_|_we$|phase|iter|slot|lock|full|empty|clear|clr|load|commit|rollback|stall|kill)",
    re.I,
)
OPERATORS = ["swap_eq", "swap_lt", "swap_add", "swap_and", "invert_cond", "swap_mux",
             "const_plus_one", "drop_term", "stick_reset", "drop_not"]


def fail(message):
    print(f"mutants: {message}")
    sys.exit(1)


# table and unit lists

def read_table():
    if not os.path.exists(TABLE):
        return []
    rows = []
    for text in open(TABLE):
        text = text.rstrip("\n")
        if not text or text.startswith("#") or text.startswith("id\t"):
            continue
        fields = text.split("\t")
        if len(fields) != len(COLUMNS):
            fail(f"{TABLE}: cannot parse row '{text}'")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(rows):
    with open(TABLE, "w") as handle:
        handle.write(TABLE_HEADER)
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[name]) for name in COLUMNS) + "\n")


def read_units():
    units = {}
    for text in open(UNITS):
        fields = text.split("#", 1)[0].split()
        if fields:
            if len(fields) < 4:
                fail(f"{UNITS}: unit '{fields[0]}' needs a row count, a test target and files")
            units[fields[0]] = {"rows": int(fields[1]), "test": fields[2], "files": fields[3:]}
    return units


def read_joined():
    if not os.path.exists(JOINED):
        return []
    return [text.split("#", 1)[0].strip() for text in open(JOINED) if text.split("#", 1)[0].strip()]


# line analysis

def tokens(code):
    return [(match.start(), match.group()) for match in TOKEN.finditer(code)]


def significant(code):
    return [(position, text) for position, text in tokens(code)
            if not text.isspace() and not text.startswith("//")]


def replace(code, position, old, new):
    return code[:position] + new + code[position + len(old):]


def depths(items):
    paren, bracket, result = 0, 0, []
    for _, text in items:
        if text in ")]}":
            paren -= text in ")}"
            bracket -= text == "]"
        result.append((paren, bracket))
        if text in "([{":
            paren += text in "({"
            bracket += text == "["
    return result


def assignment_index(items):
    """Returns (start, index) of a statement that starts on this line and its assignment operator."""
    levels = depths(items)
    start = 0
    while start < len(items):
        text = items[start][1]
        following = items[start + 1][1] if start + 1 < len(items) else ""
        if text == "else":
            start += 1
        elif text == "if" and following == "(":
            close = closing(items, levels, start + 1)
            if close is None:
                return None, None
            start = close + 1
        elif following == ":" and re.match(r"^\w+$", text) and "?" not in [t for _, t in items]:
            start += 2
        else:
            break
    for index in range(start, len(items)):
        if items[index][1] in ("=", "<=") and levels[index] == levels[start]:
            before = [t for _, t in items[start:index]]
            if before and all(re.match(r"^[\w.\[\]{},:+\-]+$", t) for t in before):
                return start, index
            break
    return start, None


def binary(items, index):
    if index == 0:
        return False
    previous = items[index - 1][1]
    return bool(re.match(r"^[\w$')\]}]", previous)) and previous not in ("if", "else", "return")


def mutate(code, operator, file_text):
    items = significant(code)
    levels = depths(items)
    start, assign = assignment_index(items)
    lhs_end = assign if assign is not None else -1

    def pick(condition):
        for index, (position, text) in enumerate(items):
            if index > lhs_end and index != assign and condition(index, text):
                return index, position, text
        return None

    if operator == "swap_eq":
        found = pick(lambda i, t: t in ("==", "!="))
        if found:
            return replace(code, found[1], found[2], "!=" if found[2] == "==" else "==")
    elif operator == "swap_lt":
        swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
        found = pick(lambda i, t: t in swap and levels[i][1] == 0)
        if found:
            return replace(code, found[1], found[2], swap[found[2]])
    elif operator == "swap_add":
        found = pick(lambda i, t: t in ("+", "-") and levels[i][1] == 0 and binary(items, i))
        if found:
            return replace(code, found[1], found[2], "-" if found[2] == "+" else "+")
    elif operator == "swap_and":
        swap = {"&": "|", "|": "&", "&&": "||", "||": "&&"}
        found = pick(lambda i, t: t in swap and levels[i][1] == 0 and binary(items, i))
        if found:
            return replace(code, found[1], found[2], swap[found[2]])
    elif operator == "invert_cond":
        for index, (position, text) in enumerate(items[:-1]):
            if text == "if" and items[index + 1][1] == "(":
                close = closing(items, levels, index + 1)
                if close is not None:
                    inner = code[items[index + 1][0] + 1:items[close][0]]
                    return code[:items[index + 1][0]] + "(!(" + inner + "))" + code[items[close][0] + 1:]
    elif operator == "swap_mux":
        for index, (position, text) in enumerate(items):
            if text == "?" and index > lhs_end:
                colon = matching_colon(items, levels, index)
                end = arm_end(items, levels, colon) if colon is not None else None
                if end is not None:
                    first = code[items[index + 1][0]:items[colon][0]].strip()
                    second = code[items[colon + 1][0]:items[end - 1][0] + len(items[end - 1][1])]
                    return (code[:items[index + 1][0]] + second.strip() + " : " + first +
                            code[items[end - 1][0] + len(items[end - 1][1]):])
                return None
    elif operator == "const_plus_one":
        found = pick(lambda i, t: levels[i][1] == 0 and re.match(r"^\d", t) and
                     not (i + 1 < len(items) and items[i + 1][1] == "'"))
        if found:
            bumped = plus_one(found[2])
            if bumped:
                return replace(code, found[1], found[2], bumped)
    elif operator == "drop_term":
        found = pick(lambda i, t: t in ("+", "-", "&", "|", "^", "&&", "||") and levels[i][1] == 0
                     and binary(items, i))
        if found:
            end = operand_end(items, levels, found[0] + 1)
            if end is not None:
                stop = items[end - 1][0] + len(items[end - 1][1])
                return code[:found[1]].rstrip() + code[stop:]
    elif operator == "stick_reset":
        if assign is not None and items[assign][1] == "<=" and items[-1][1] == ";":
            target = code[items[start][0]:items[assign][0]].strip()
            value = reset_value(file_text, target)
            rhs = code[items[assign + 1][0]:items[-1][0]].strip()
            if rhs != value:
                return code[:items[assign + 1][0]] + value + code[items[-1][0]:]
    elif operator == "drop_not":
        found = pick(lambda i, t: t in ("!", "~") and not binary(items, i))
        if found:
            return replace(code, found[1], found[2], "")
    return None


def closing(items, levels, open_index):
    for index in range(open_index + 1, len(items)):
        if items[index][1] == ")" and levels[index][0] == levels[open_index][0]:
            return index
    return None


def matching_colon(items, levels, question):
    nested = 0
    for index in range(question + 1, len(items)):
        if levels[index] != levels[question]:
            continue
        if items[index][1] == "?":
            nested += 1
        elif items[index][1] == ":":
            if nested == 0:
                return index
            nested -= 1
    return None


def arm_end(items, levels, colon):
    for index in range(colon + 1, len(items)):
        if levels[index][0] < levels[colon][0] or (levels[index] == levels[colon] and
                                                      items[index][1] in (";", ",", "?", ":")):
            return index if index > colon + 1 and items[index][1] != "?" else None
    return None


def operand_end(items, levels, start):
    index = start
    while index < len(items) and items[index][1] in ("!", "~", "-"):
        index += 1
    if index >= len(items):
        return None
    if items[index][1] in ("(", "{"):
        for close in range(index + 1, len(items)):
            if levels[close][0] == levels[index][0] and items[close][1] in (")", "}"):
                return close + 1
        return None
    if not re.match(r"^[\w$'`]", items[index][1]):
        return None
    index += 1
    while index < len(items) and (items[index][1] in ("[", ".", "::", "(") or
                                  (index > 0 and items[index - 1][1] in (".", "::"))):
        if items[index][1] in ("[", "("):
            for close in range(index + 1, len(items)):
                if levels[close] == levels[index] and items[close][1] in ("]", ")"):
                    index = close
                    break
            else:
                return None
        index += 1
    return index


def plus_one(literal):
    sized = re.match(r"^(\d+)'([sS]?)([bBdDhH])([0-9a-fA-F_]+)$", literal)
    if sized:
        width, sign, base, digits = sized.groups()
        radix = {"b": 2, "d": 10, "h": 16}[base.lower()]
        value = int(digits.replace("_", ""), radix) + 1
        if value >= 1 << int(width):
            return None
        text = {2: format(value, "b"), 10: str(value), 16: format(value, "x")}[radix]
        return f"{width}'{sign}{base}{text}"
    if re.match(r"^\d[\d_]*$", literal):
        return str(int(literal.replace("_", "")) + 1)
    return None


def reset_value(file_text, target):
    pattern = re.compile(r"^\s*" + re.escape(target) + r"\s*<=\s*('[01]|\d+'[bBdDhH][0-9a-fA-F_]+|[A-Z][A-Z0-9_]*)\s*;",
                         re.M)
    found = pattern.search(file_text)
    return found.group(1) if found else "'0"


def code_lines(path):
    """Yields (number, line, code) for lines that are live in simulation and not assertions."""
    stack = []
    in_block_comment = False
    for number, line in enumerate(open(path), 1):
        text = line.rstrip("\n")
        code = text
        if in_block_comment:
            if "*/" not in code:
                continue
            code = code.split("*/", 1)[1]
            in_block_comment = False
        code = re.sub(r"/\*.*?\*/", "", code)
        if "/*" in code:
            code, in_block_comment = code.split("/*", 1)[0], True
        code = code.split("//", 1)[0]
        stripped = code.strip()
        directive = re.match(r"^`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", stripped)
        if directive:
            kind, name = directive.groups()
            if kind in ("ifdef", "ifndef"):
                stack.append((kind, name))
            elif kind in ("else", "elsif") and stack:
                opening, macro = stack.pop()
                stack.append(("ifndef" if opening == "ifdef" else "ifdef", macro))
            elif kind == "endif" and stack:
                stack.pop()
            continue
        # sim-only regions hold the assertions, synthesis-only regions never run in a test
        if any(macro == "SYNTHESIS" for _, macro in stack):
            continue
        if not stripped or stripped.startswith("`") or ASSERTION.search(stripped):
            continue
        if DECLARATION.match(stripped) and not re.match(r"^(else\s+if|if|end\s+else)\b", stripped):
            continue
        if re.match(r"^\.[A-Z][A-Z0-9_]*\s*\(", stripped) or re.search(r"rst_n\b|begin\s*:", stripped):
            continue
        if stripped.startswith("end") and not re.match(r"^end\s+else\s+if\b", stripped):
            continue
        yield number, text, code


def constant_only(code):
    names = [t for _, t in significant(code) if re.match(r"^[A-Za-z_]\w*$", t)]
    keywords = {"if", "else", "begin", "end", "assign"}
    names = [n for n in names if n not in keywords]
    return all(n.isupper() or n.startswith("g_") for n in names)


def is_control(code):
    items = significant(code)
    start, assign = assignment_index(items)
    if assign is None and re.match(r"^\s*(end\s+)?(else\s+)?if\b", code):
        return True
    levels = depths(items)
    compares = any(t in ("==", "!=", "<", ">", ">=", "<=") and i != assign and levels[i][1] == 0
                   for i, (_, t) in enumerate(items))
    names = [t for _, t in items if re.match(r"^[A-Za-z_]\w*$", t)]
    if assign is not None:
        target = [t for _, t in items[start:assign] if re.match(r"^[A-Za-z_]\w*$", t)]
        return bool(target and CONTROL_NAME.search(target[0])) or compares
    return compares or any(CONTROL_NAME.search(name) for name in names)


def candidates(files):
    found = []
    for path in files:
        file_text = open(path).read()
        for number, line, code in code_lines(path):
            if constant_only(code):
                continue
            operators = [name for name in OPERATORS if (mutate(code, name, file_text) or code) != code]
            if operators:
                found.append((path, number, line, code, operators, is_control(code)))
    return found


def random_source(directory, seed):
    os.makedirs(directory, exist_ok=True)
    path = os.path.join(directory, "random_" + hashlib.sha256(seed.encode()).hexdigest()[:16])
    with open(path, "wb") as handle:
        for block in range(256):
            handle.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())
    return path


def shuf(items, count, source):
    if count <= 0 or not items:
        return []
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="".join(item + "\n" for item in items), text=True,
                            capture_output=True, check=True)
    return result.stdout.split()


# draw

def draw(args):
    units = read_units()
    if args.unit not in units:
        fail(f"unit '{args.unit}' is not in {UNITS}")
    unit = units[args.unit]
    files = []
    for pattern in unit["files"]:
        found = sorted(glob.glob(pattern))
        if not found:
            fail(f"{pattern} of unit {args.unit} matches no file")
        files += [path for path in found if path not in files]
    rows = read_table()
    mine = [row for row in rows if row["unit"] == args.unit]
    if len(mine) + args.count > unit["rows"]:
        fail(f"unit {args.unit} has {len(mine)} of its {unit['rows']} rows, {args.count} more is too many")

    taken = {(row["file"], row["old"].strip()) for row in rows}
    pool = [entry for entry in candidates(files) if (entry[0], entry[2].strip()) not in taken]
    control = [entry for entry in pool if entry[5]]
    datapath = [entry for entry in pool if not entry[5]]

    # the odd row goes to whichever class the table has fewer of
    control_rows = sum(row["class"] == "control" for row in rows)
    control_count = args.count // 2
    if args.count % 2 and control_rows <= len(rows) - control_rows:
        control_count += 1
    if control_count > len(control) or args.count - control_count > len(datapath):
        fail(f"unit {args.unit} has {len(control)} control and {len(datapath)} datapath candidate lines")

    seed = f"{args.unit}:{len(mine)}"
    source = random_source(args.build, seed)
    keyed = {f"{entry[0]}:{entry[1]}": entry for entry in pool}
    chosen = shuf([f"{e[0]}:{e[1]}" for e in control], control_count, source)
    chosen += shuf([f"{e[0]}:{e[1]}" for e in datapath], args.count - control_count, source)

    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    for key in chosen:
        path, number, line, code, operators, control_line = keyed[key]
        operator = shuf(operators, 1, random_source(args.build, f"{seed}:{key}"))[0]
        new_code = mutate(code, operator, open(path).read())
        new_line = line.replace(code, new_code, 1) if code in line else new_code
        rows.append({
            "id": f"M{next_id:02d}", "unit": args.unit, "file": path, "line": number,
            "old": line.strip().replace("\t", " "), "new": new_line.strip().replace("\t", " "),
            "operator": operator, "class": "control" if control_line else "datapath",
            "test": unit["test"], "status": "drawn", "waiver": "",
        })
        print(f"M{next_id:02d} {path}:{number} {operator}: {line.strip()}  ->  {new_line.strip()}")
        next_id += 1
    write_table(rows)


# run

def repository_files():
    listed = subprocess.run(["git", "ls-files", "-z", "--cached", "--others", "--exclude-standard"],
                            capture_output=True, text=True)
    if listed.returncode == 0:
        return [path for path in listed.stdout.split("\0") if path and os.path.isfile(path)]
    found = []
    for folder, subfolders, names in os.walk("."):
        subfolders[:] = [name for name in subfolders if not (folder == "." and name in ("build", ".git"))]
        found += [os.path.relpath(os.path.join(folder, name)) for name in names]
    return found


def make_copy(files, destination):
    if os.path.exists(destination):
        shutil.rmtree(destination)
    for path in files:
        target = os.path.join(destination, path)
        os.makedirs(os.path.dirname(target), exist_ok=True)
        shutil.copy2(path, target)


def write_mutated(source, target, number, new):
    """Writes source to target with line number replaced by new, keeping its indent."""
    lines = open(source).read().split("\n")
    original = lines[number - 1]
    lines[number - 1] = original[:len(original) - len(original.lstrip())] + new
    open(target, "w").write("\n".join(lines))


def locate(row):
    if not os.path.exists(row["file"]):
        return None
    lines = open(row["file"]).read().split("\n")
    number = int(row["line"])
    if 0 < number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number
    matches = [index + 1 for index, line in enumerate(lines) if line.strip() == row["old"]]
    return min(matches, key=lambda index: abs(index - number)) if matches else None


def clean_environment():
    return {name: value for name, value in os.environ.items()
            if name not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}


def share_cache(cache):
    """Points every copy at one compiler cache, unless the caller chose one."""
    os.environ.setdefault("CCACHE_DIR", os.path.abspath(cache))


# Mutant runs are built without coverage, which only slows their builds.
def run_test(make, folder, test, jobs, timeout, log, recache=False):
    """Returns the exit code (None on a time-out), the wall time and the CPU time of the make tree."""
    environment = clean_environment()
    if recache:
        environment["CCACHE_RECACHE"] = "1"
    start = time.time()
    with open(log, "w") as handle:
        goals = test.split(",")
        process = subprocess.Popen(make.split() + ["--no-print-directory", "-C", folder, *goals, f"JOBS={jobs}",
                                                   "COVERAGE_FLAGS="],
                                   stdout=handle, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                   start_new_session=True, env=environment)

        # wait4 gives the CPU time of make and every process it waited for
        code = None
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                code = os.waitstatus_to_exitcode(status)
                break
            if time.time() - start > timeout:
                os.killpg(process.pid, signal.SIGKILL)
                pid, status, usage = os.wait4(process.pid, 0)
                break
            time.sleep(0.5)
        process.returncode = code if code is not None else -signal.SIGKILL
    return code, time.time() - start, usage.ru_utime + usage.ru_stime


def build_broken(log):
    text = open(log, errors="replace").read()
    return "Exiting due to" in text or re.search(r"\.(cpp|h):\d+:\d+: error:", text) is not None


# A test target that wraps its simulator in timeout(1) fails with status 124
# when the wall-clock guard stops it, which is no kill.
def guard_expired(log):
    text = open(log, errors="replace").read()
    return re.search(r"\] Error 124$", text, re.MULTILINE) is not None


def run(args):
    rows = read_table()
    joined = args.units.split(",") if args.units else read_joined()
    units = read_units()
    if not joined:
        print("mutants: no unit has joined, nothing to run")
        return
    for name in joined:
        if name not in units:
            fail(f"joined unit '{name}' is not in {UNITS}")
        if not any(row["unit"] == name for row in rows):
            fail(f"joined unit '{name}' has no rows in {TABLE}")
    waivers = [row for row in rows if row["waiver"] and not row["waiver"].startswith(EQUIVALENT)]
    if len(waivers) > MAX_WAIVERS:
        fail(f"{len(waivers)} waivers in {TABLE}, at most {MAX_WAIVERS} are allowed")

    selected = [row for row in rows if row["unit"] in joined]
    problems = []
    for row in selected:
        number = locate(row)
        if number is None:
            row["status"] = "gone"
            problems.append(f"{row['id']}: line '{row['old']}' is gone from {row['file']}, put its fault on "
                            "the line that now does its job, or remove the row if the job is gone")
        else:
            row["line"] = number
    live = [row for row in selected if row["status"] != "gone"]
    proofs = [row for row in live if row["waiver"].startswith(EQUIVALENT)]
    os.makedirs(args.build, exist_ok=True)
    proved = set()
    for row in proofs:
        if recorded_proof(row, os.path.abspath(args.build)):
            print(f"{row['id']} eqy: proved by make mutants-eqy on the same sources", flush=True)
            proved.add(row["id"])

    files = repository_files()
    share_cache(args.cache)
    workers = max(1, args.jobs // 2)
    pool = concurrent.futures.ThreadPoolExecutor(max_workers=workers)

    # Unmutated runs give the pass reference and the time limit. They run
    # with CCACHE_RECACHE, so the limit comes from a full compile and the
    # cache then holds every object of the target for its mutants.
    def baseline(test):
        folder = os.path.join(args.build, "base_" + test.replace(",", "+"))
        make_copy(files, folder)
        code, elapsed, cpu = run_test(args.make, folder, test, 2, args.timeout, folder + ".log", recache=True)
        shutil.rmtree(folder)
        return test, code, elapsed, cpu

    def trial(row):
        folder = os.path.join(args.build, row["id"])
        log = folder + ".log"
        make_copy(files, folder)
        target = os.path.join(folder, row["file"])
        write_mutated(target, target, row["line"], row["new"])
        code, elapsed, cpu = run_test(args.make, folder, row["test"], 2, limits[row["test"]], log)
        if code is None:
            status = "time-out"
        elif code == 0:
            status = "survived"
        elif build_broken(log):
            status = "no-build"
        elif guard_expired(log):
            status = "time-out"
        else:
            status = "killed"
        shutil.rmtree(folder)
        return row, status, elapsed, cpu

    # Baselines start in the order of the units file, which lists the longest
    # builds first. The rows of a target start as soon as its baseline passes.
    order = list(units)
    tests = sorted({row["test"] for row in live},
                   key=lambda test: min(order.index(row["unit"]) for row in live if row["test"] == test))
    limits = {}
    checks = {pool.submit(prove_row, row, os.path.abspath(args.build), 2, False): row
              for row in proofs if row["id"] not in proved}
    baselines = {pool.submit(baseline, test) for test in tests}
    pending = set(checks) | baselines
    while pending:
        done, pending = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
        for future in done:
            result = future.result()
            if future in checks:
                problems += result
                if not result:
                    proved.add(checks[future]["id"])
                continue
            if future in baselines:
                test, code, elapsed, cpu = result
                print(f"baseline {test}: exit {code} ({elapsed:.0f} s, {cpu:.0f} s CPU)", flush=True)
                if code != 0:
                    problems.append(f"{test} fails without a mutant, log {args.build}/base_{test.replace(',', '+')}.log")
                    continue
                limits[test] = max(args.min_timeout, 5 * elapsed)
                pending |= {pool.submit(trial, row) for row in live if row["test"] == test}
                continue
            row, status, elapsed, cpu = result
            row["status"] = status
            print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {row['operator']} {row['class']} "
                  f"{row['test']}: {status} ({elapsed:.0f} s, {cpu:.0f} s CPU)", flush=True)
            if status == "survived" and row["waiver"].startswith(EQUIVALENT):
                print(f"    {row['waiver']}")
            elif status == "survived" and row["waiver"]:
                print(f"    waived: {row['waiver']}")
            elif status == "survived":
                problems.append(f"{row['id']} survived {row['test']}: add a test or prove it equivalent")
            elif status == "no-build":
                problems.append(f"{row['id']} does not build, remove the row and draw a replacement")
            elif status == "time-out":
                problems.append(f"{row['id']} ran past {limits[row['test']]:.0f} s or the wall-clock guard of "
                                f"{row['test']} without a result")
    pool.shutdown()
    write_table(rows)

    counts = {name: sum(row["status"] == name for row in selected)
              for name in ("killed", "survived", "no-build", "time-out", "gone")}
    survivors = [row for row in selected if row["status"] == "survived"]
    equivalent = sum(row["id"] in proved for row in survivors)
    waived = sum(bool(row["waiver"]) and not row["waiver"].startswith(EQUIVALENT) for row in survivors)
    print(f"mutants of {' '.join(joined)}: {len(selected)} rows, " +
          ", ".join(f"{value} {name}" for name, value in counts.items()) +
          f"; of the survivors {equivalent} proved equivalent by eqy, {waived} waived, "
          f"{len(survivors) - equivalent - waived} unexplained")
    for problem in problems:
        print(f"mutants: {problem}")
    if problems:
        sys.exit(1)


# equivalence of a surviving mutant

def eqy_design(sources, top, replaced, replacement):
    libraries = sorted(glob.glob(os.path.join(os.environ.get("FLOW_HOME", "/opt/orfs/flow"),
                                              "platforms/asap7/lib/NLDM/fakeram7_*.lib")))
    if not libraries:
        fail("no fakeram7 Liberty files for the RAM macros")
    files = [replacement if path == replaced else os.path.abspath(path) for path in sources]
    return (f"read_liberty -lib {' '.join(libraries)}\n"
            f"read_slang -D SYNTHESIS {' '.join(files)} --top {top}\nprep -top {top}\n")


def run_eqy(row, number, new, name, folder, jobs):
    """Proves the file of row with line number replaced by new against the design; returns the eqy verdict."""
    listing = os.path.join(EQY_FOLDER, f"{row['id']}.files")
    if not os.path.exists(listing):
        fail(f"{listing} is missing")
    sources = open(listing).read().split()
    if row["file"] not in sources:
        fail(f"{listing} does not list {row['file']}")
    extra_path = os.path.join(EQY_FOLDER, f"{row['id']}.eqy")
    extra = open(extra_path).read() if os.path.exists(extra_path) else ""
    strategy = "" if re.search(r"^\[strategy\b", extra, re.MULTILINE) else \
        "[strategy sby]\nuse sby\ndepth 2\nengine smtbmc bitwuzla\n"

    work = os.path.join(folder, f"eqy_{name}")
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(work)
    gate_file = os.path.join(work, os.path.basename(row["file"]))
    write_mutated(row["file"], gate_file, number, new)
    top = os.path.splitext(os.path.basename(row["file"]))[0]
    config = os.path.join(work, f"{name}.eqy")
    open(config, "w").write(f"[gold]\n{eqy_design(sources, top, None, None)}\n"
                            f"[gate]\n{eqy_design(sources, top, row['file'], gate_file)}\n"
                            f"{extra}\n{strategy}")
    start = time.time()
    with open(os.path.join(work, "eqy.log"), "w") as log:
        result = subprocess.run(["eqy", "-f", "-j", str(jobs), config], cwd=work, stdin=subprocess.DEVNULL,
                                stdout=log, stderr=subprocess.STDOUT)
    text = open(os.path.join(work, "eqy.log"), errors="replace").read()
    done = re.findall(r"DONE \((\w+), rc=(\d+)\)", text)
    proved = len(re.findall(r"Proved equivalence of partition", text))
    differ = len(re.findall(r"partitions not equivalent", text))
    if not done:
        verdict = "ERROR"
    elif done[-1][0] == "PASS" and result.returncode == 0 and proved > 0 and differ == 0:
        verdict = "PASS"
    elif done[-1][0] == "FAIL" and differ > 0:
        verdict = "FAIL"
    else:
        verdict = "ERROR"
    return verdict, proved, differ, time.time() - start, os.path.join(work, "eqy.log")


def proof_key(row, number):
    """Digest of everything a proof reads, so a recorded result is used only for the same sources."""
    digest = hashlib.sha256()
    digest.update(f"{row['id']}\n{number}\n{row['new']}\n".encode())
    for suffix in ("files", "eqy", "control"):
        path = os.path.join(EQY_FOLDER, f"{row['id']}.{suffix}")
        digest.update(open(path, "rb").read() if os.path.exists(path) else b"-")
    listing = os.path.join(EQY_FOLDER, f"{row['id']}.files")
    for path in open(listing).read().split() if os.path.exists(listing) else []:
        digest.update(open(path, "rb").read() if os.path.exists(path) else b"-")
    digest.update(open(__file__, "rb").read())
    return digest.hexdigest()


def recorded_proof(row, folder):
    number = locate(row)
    path = os.path.join(folder, f"{row['id']}.proof")
    return number is not None and os.path.exists(path) and open(path).read().strip() == proof_key(row, number)


def prove_row(row, folder, jobs, control):
    """Runs the proof of a row and, when asked, its control; returns the problems found."""
    number = locate(row)
    if number is None:
        return [f"{row['id']}: its line is gone from {row['file']}"]
    record = os.path.join(folder, f"{row['id']}.proof")
    if os.path.exists(record):
        os.remove(record)
    problems = prove_checks(row, number, folder, jobs, control)
    if not problems:
        open(record, "w").write(proof_key(row, number) + "\n")
    return problems


def prove_checks(row, number, folder, jobs, control):
    problems = []
    verdict, proved, differ, elapsed, log = run_eqy(row, number, row["new"], row["id"], folder, jobs)
    print(f"{row['id']} eqy: {verdict}, {proved} partitions proved, {differ} not equivalent ({elapsed:.0f} s)",
          flush=True)
    if verdict != "PASS":
        problems.append(f"{row['id']}: eqy did not prove the mutant equivalent, log {log}")
    if not control:
        return problems

    # the control is a fault in the same file that the same proof must reject
    listing = os.path.join(EQY_FOLDER, f"{row['id']}.control")
    if not os.path.exists(listing):
        return problems + [f"{listing} is missing"]
    fields = open(listing).read().strip("\n").split("\t")
    if len(fields) != 2:
        return problems + [f"{listing}: expected one line of old and new text separated by a tab"]
    target = dict(row, old=fields[0], line=number)
    control_number = locate(target)
    if control_number is None:
        return problems + [f"{listing}: line '{fields[0]}' is not in {row['file']}"]
    verdict, proved, differ, elapsed, log = run_eqy(row, control_number, fields[1], row["id"] + "_control",
                                                    folder, jobs)
    print(f"{row['id']} control eqy: {verdict}, {proved} partitions proved, {differ} not equivalent "
          f"({elapsed:.0f} s)", flush=True)
    if verdict != "FAIL":
        problems.append(f"{row['id']}: eqy did not reject the control fault, log {log}")
    return problems


def prove(args):
    rows = {row["id"]: row for row in read_table()}
    if args.id not in rows:
        fail(f"no row {args.id} in {TABLE}")
    problems = prove_row(rows[args.id], os.path.abspath(args.build), args.jobs, control=True)
    for problem in problems:
        print(f"mutants: {problem}")
    if problems:
        sys.exit(1)


parser = argparse.ArgumentParser()
commands = parser.add_subparsers(dest="command", required=True)
draw_parser = commands.add_parser("draw")
draw_parser.add_argument("--unit", required=True)
draw_parser.add_argument("--count", type=int, required=True)
draw_parser.add_argument("--build", default="build/infra/mutants")
prove_parser = commands.add_parser("prove")
prove_parser.add_argument("--id", required=True)
prove_parser.add_argument("--build", default="build/infra/mutants")
prove_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
run_parser = commands.add_parser("run")
run_parser.add_argument("--build", default="build/infra/mutants")
run_parser.add_argument("--make", default="make")
run_parser.add_argument("--cache", default="build/ccache", help="compiler cache shared by the copies")
run_parser.add_argument("--units", default="", help="comma-separated units instead of the joined ones")
run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
run_parser.add_argument("--timeout", type=float, default=1800)
run_parser.add_argument("--min-timeout", type=float, default=120)
arguments = parser.parse_args()
if arguments.command == "draw":
    draw(arguments)
elif arguments.command == "prove":
    prove(arguments)
else:
    run(arguments)
