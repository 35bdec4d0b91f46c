#!/usr/bin/env python3
import argparse
import csv
import fnmatch
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
HERE = ROOT / "dv" / "mutants"
TABLE = HERE / "mutants.tsv"
RANDOM_SOURCE = HERE / "random_source"
FOLDERS = ("rtl/port", "rtl/ctrl", "rtl/fp", "rtl/lib", "rtl/cache", "rtl/top")
COLUMNS = ("id", "file", "line", "kind", "old", "new", "test", "status")
NOTE = "# deliberate test bugs, each applied only to a copy of the RTL under the build folder"
CONTROL_LINES = 15
DATAPATH_LINES = 15

# unit of each file, and the test that runs it
UNITS = (
    ("mk_ram_*", "ram", "ram"),
    ("mk_clock_gate*", "clock_gate", "clock_gate"),
    ("mk_sync_2ff*", "sync", "sync"),
    ("mk_fifo*", "fifo", "fifo"),
    ("mk_fp_fma*", "fp_fma", "fp_fma"),
    ("mk_fp_lzc*", "fp_fma", "fp_fma"),
    ("mk_fp_align*", "fp_fma", "fp_fma"),
    ("mk_fp_round*", "fp_fma", "fp_fma"),
    ("mk_fp_add*", "fp_opt", "fp_opt"),
    ("mk_fp_sqrt*", "fp_opt", "fp_opt"),
    ("mk_fp_quotient*", "fp_opt", "fp_opt"),
    ("mk_opt_*", "fp_opt", "fp_opt"),
    ("mk_fp_*", "fp_misc", "fp_misc"),
    ("mk_rob*", "rob", "rob"),
    ("mk_row_cache*", "row_cache", "row_cache"),
    ("mk_reduce*", "reduce", "reduce"),
    ("mk_row_addr*", "row_addr", "row_addr"),
    ("mk_row_writer*", "row_writer", "row_writer"),
    ("mk_update_table*", "update_table", "update_table"),
    ("mk_unpack*", "unpack", "unpack"),
    ("mk_port*", "port", "fp32_sum_many_bags"),
    ("mk_ctl_axi*", "ctl_axi", "ctl_axi"),
    ("mk_index_streamer*", "index_streamer", "index_streamer"),
    ("mk_job_engine*", "job_engine", "job_engine"),
    ("mk_out_writer*", "out_writer", "out_writer"),
    ("mk_regs*", "regs", "regs"),
    ("mk_power_ctrl*", "power_ctrl", "power_ctrl"),
    ("mk_emb*", "emb", "qchannel"),
)

CONTROL_NAME = re.compile(
    r"(^|_)(state|next|valid|ready|count|counter|pointer|ptr|read|write|credit|credits|pending|"
    r"busy|full|empty|grant|stall|done|free|active|request|accept|enable|open|occupied|level|"
    r"outstanding|halted|marked|fire|push|pop|head|index|sequence|seq|last|first)(_|$|\d)")
HANDSHAKE_NAME = re.compile(r"(valid|ready|last|enable|busy|done|stall|grant|full|empty|error|match|"
                            r"hit|flag|abort|halt)$")
DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|int|integer|longint|input|output|inout|localparam|parameter|typedef|"
    r"genvar|var|const|automatic|signed|unsigned|[a-z_][a-z0-9_]*_[te])\b")
SKIP_WORDS = re.compile(r"\b(for|assert|assume|cover|import|localparam|parameter|typedef)\b|"
                        r"\$(display|error|fatal)")

TOKEN = re.compile(r"""
    (?P<space>\s+)
  | (?P<string>"(?:[^"\\]|\\.)*")
  | (?P<sized>\d[\d_]*\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+)
  | (?P<based>'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+)
  | (?P<fill>'[01xXzZ])
  | (?P<number>\d[\d_]*(?:\.\d+)?)
  | (?P<tick>')
  | (?P<name>[$`]?[A-Za-z_][A-Za-z0-9_$]*)
  | (?P<operator><<<|>>>|===|!==|<<|>>|<=|>=|==|!=|&&|\|\||->|\+:|-:|::|~&|~\||~\^|\^~|\+\+|--|
                 \+=|-=|[-+*/%<>=!~&|^?:;,.\#@(){}\[\]])
""", re.VERBOSE)


class Token:
    def __init__(self, kind, text, start):
        self.kind = kind
        self.text = text
        self.start = start
        self.excluded = False
        self.bracket = 0
        self.paren = 0


def strip_comments(lines):
    code, block = [], False
    for line in lines:
        out, i = "", 0
        while i < len(line):
            if block:
                end = line.find("*/", i)
                if end < 0:
                    i = len(line)
                else:
                    block, i = False, end + 2
                continue
            if line.startswith("//", i):
                break
            if line.startswith("/*", i):
                block, i = True, i + 2
                continue
            if line[i] == '"':
                end = i + 1
                while end < len(line) and line[end] != '"':
                    end += 2 if line[end] == "\\" else 1
                out += line[i:end + 1]
                i = end + 1
                continue
            out += line[i]
            i += 1
        code.append(out)
    return code


def tokenize(text):
    tokens, position = [], 0
    while position < len(text):
        match = TOKEN.match(text, position)
        if match is None:
            tokens.append(Token("other", text[position], position))
            position += 1
            continue
        if match.lastgroup != "space":
            tokens.append(Token(match.lastgroup, match.group(), position))
        position = match.end()
    return tokens


def operand_end(token):
    return token is not None and (token.kind in ("name", "number", "sized", "based", "fill")
                                  or token.text in (")", "]", "}"))


def literal_value(token):
    if token.kind == "number" and "." not in token.text:
        return int(token.text.replace("_", ""))
    if token.kind == "sized":
        width, _, rest = token.text.partition("'")
        rest = rest.strip().lstrip("sS")
        base = {"b": 2, "o": 8, "d": 10, "h": 16}[rest[0].lower()]
        digits = rest[1:].strip().replace("_", "")
        if re.search(r"[xXzZ?]", digits):
            return None
        return int(digits, base)
    return None


def mark_exclusions(tokens, carried_paren, carried_bracket):
    # operators inside selects, cast widths and system function arguments are left alone
    paren, bracket = carried_paren, carried_bracket
    stack = []
    for index, token in enumerate(tokens):
        token.paren, token.bracket = paren, bracket
        if token.text == "(":
            before = tokens[index - 1] if index else None
            stack.append((index, before is not None and before.kind == "name"
                          and before.text.startswith("$")))
            paren += 1
        elif token.text == ")":
            paren -= 1
            if stack:
                opened, system = stack.pop()
                after = tokens[index + 1] if index + 1 < len(tokens) else None
                if system or (after is not None and after.kind == "tick"):
                    for inner in tokens[opened:index + 1]:
                        inner.excluded = True
        elif token.text == "[":
            bracket += 1
        elif token.text == "]":
            bracket -= 1
        token.excluded = token.excluded or token.bracket > 0 or bracket > 0
    for index, token in enumerate(tokens):
        after = tokens[index + 1] if index + 1 < len(tokens) else None
        if token.kind == "number" and after is not None and after.text in ("'", "{"):
            token.excluded = True
    return paren, bracket


def mutations(tokens, text, nonblocking):
    # ordered operator list, each yielding (start, end, replacement) or None
    def previous(index):
        return tokens[index - 1] if index else None

    def binary(index):
        return operand_end(previous(index))

    def find(predicate, replacement):
        for index, token in enumerate(tokens):
            if not token.excluded and predicate(index, token):
                new = replacement(index, token)
                if new is not None:
                    return token.start, token.start + len(token.text), new
        return None

    def literal_one(token):
        return token is not None and literal_value(token) == 1 and token.kind in ("number", "sized")

    def plus_one(index, token):
        value = literal_value(token)
        if value is None:
            return None
        if token.kind == "number":
            return str(value + 1)
        width, _, rest = token.text.partition("'")
        if value + 1 >= (1 << int(width.strip().replace("_", ""))):
            return None
        match = re.fullmatch(r"([sS]?[bBoOdDhH])\s*([0-9a-fA-F_]+)", rest.strip())
        radix = match.group(1)[-1].lower()
        digits = {"b": "b", "o": "o", "d": "d", "h": "x"}[radix]
        size = len(match.group(2).replace("_", "")) if radix != "d" else 0
        return f"{width.strip()}'{match.group(1)}{format(value + 1, digits).zfill(size)}"

    rules = (
        ("==", lambda i, t: t.text == "==", lambda i, t: "!="),
        ("!=", lambda i, t: t.text == "!=", lambda i, t: "=="),
        ("&&", lambda i, t: t.text == "&&", lambda i, t: "||"),
        ("||", lambda i, t: t.text == "||", lambda i, t: "&&"),
        ("<", lambda i, t: t.text == "<", lambda i, t: "<="),
        ("<=", lambda i, t: t.text == "<=" and i not in nonblocking, lambda i, t: "<"),
        (">", lambda i, t: t.text == ">", lambda i, t: ">="),
        (">=", lambda i, t: t.text == ">=", lambda i, t: ">"),
        ("+ 1", lambda i, t: t.text == "+" and binary(i) and i + 1 < len(tokens)
         and literal_one(tokens[i + 1]) and not tokens[i + 1].excluded, lambda i, t: "-"),
        ("+", lambda i, t: t.text == "+" and binary(i), lambda i, t: "-"),
        ("-", lambda i, t: t.text == "-" and binary(i), lambda i, t: "+"),
        ("&", lambda i, t: t.text == "&" and binary(i), lambda i, t: "|"),
        ("|", lambda i, t: t.text == "|" and binary(i), lambda i, t: "&"),
        ("~", lambda i, t: t.text == "~" and not binary(i), lambda i, t: ""),
        ("!", lambda i, t: t.text == "!" and not binary(i), lambda i, t: ""),
        ("1'b1", lambda i, t: t.kind == "sized" and t.text.replace(" ", "") == "1'b1",
         lambda i, t: "1'b0"),
        ("1'b0", lambda i, t: t.kind == "sized" and t.text.replace(" ", "") == "1'b0",
         lambda i, t: "1'b1"),
        ("+1", lambda i, t: t.kind in ("number", "sized"), plus_one),
    )
    for name, predicate, replacement in rules:
        found = find(predicate, replacement)
        if found is not None:
            start, end, new = found
            return name, text[:start] + new + text[end:]
    return None


def declared_names(code):
    # plain logic scalars, and vectors whose single-bit selects are flags too
    scalars, vectors = set(), set()
    for line in code:
        match = re.match(r"^\s*(?:(?:input|output|inout)\s+)?logic\s+(\[[^\]]*\]\s*)?"
                         r"([A-Za-z_][\w\s,]*?)[;,)]?\s*$", line)
        if not match:
            continue
        for name in match.group(2).split(","):
            name = name.strip()
            if re.fullmatch(r"[A-Za-z_]\w*", name):
                (vectors if match.group(1) else scalars).add(name)
    return scalars, vectors


def one_bit_target(statement_tokens, scalars, vectors):
    names = [t for t in statement_tokens if t.text not in ("assign",)]
    if not names or names[0].kind != "name":
        return False
    if len(names) > 1 and names[1].text == "[":
        depth, index = 0, 1
        for index in range(1, len(names)):
            if names[index].text == "[":
                depth += 1
            elif names[index].text == "]":
                depth -= 1
                if depth == 0:
                    break
            elif depth == 1 and names[index].text in (":", "+:", "-:"):
                return False
        following = names[index + 1].text if index + 1 < len(names) else ""
        return names[0].text in vectors and following in ("=", "<=")
    return names[0].text in scalars


def left_names(statement_tokens):
    # names assigned by a statement, read backwards from the first top-level = or <=
    depth = 0
    for index, token in enumerate(statement_tokens):
        if token.text in ("(", "[", "{"):
            depth += 1
        elif token.text in (")", "]", "}"):
            depth -= 1
        elif depth == 0 and token.text in ("=", "<=", "+=", "-="):
            break
    else:
        return []
    position = index - 1
    if position >= 0 and statement_tokens[position].text == "}":
        names = []
        while position >= 0 and statement_tokens[position].text != "{":
            if statement_tokens[position].kind == "name":
                names.append(statement_tokens[position].text)
            position -= 1
        return names
    root = None
    while position >= 0:
        token = statement_tokens[position]
        if token.text == "]":
            level = 0
            while position >= 0:
                if statement_tokens[position].text == "]":
                    level += 1
                elif statement_tokens[position].text == "[":
                    level -= 1
                    if level == 0:
                        break
                position -= 1
        elif token.kind == "name" and token.text not in ("assign", "else", "default"):
            root = token.text
        elif token.text != ".":
            break
        position -= 1
    return [root] if root else []


def candidates(path):
    relative = path.relative_to(ROOT).as_posix()
    raw = path.read_text().splitlines()
    code = strip_comments(raw)
    scalars, vectors = declared_names(code)
    arithmetic = relative.startswith("rtl/fp/")

    found = []
    block = None
    block_depth = 0
    block_lines = []
    in_ports = False
    in_function = False
    in_assign = False
    assign_lines = []
    statement_paren = statement_bracket = 0
    nba_seen = False

    def finish_block(kind):
        assigned = []
        for _, tokens in block_lines:
            assigned += left_names(tokens)
        if arithmetic:
            control = False
        elif kind == "always_ff":
            control = any("rst_n" in t.text for _, tokens in block_lines for t in tokens)
        elif kind == "assign":
            control = one_bit_target(block_lines[0][1], scalars, vectors) or any(
                HANDSHAKE_NAME.search(name) for name in assigned)
        else:
            control = any(CONTROL_NAME.search(name) or name in scalars for name in assigned)
        for number, _ in block_lines:
            for entry in found:
                if entry["line"] == number:
                    entry["kind"] = "control" if control else "datapath"
                    entry["assigned"] = assigned

    for number, (text, original) in enumerate(zip(code, raw), start=1):
        stripped = text.strip()
        if not stripped:
            continue

        # module header and port lists
        if re.match(r"^module\b", stripped):
            in_ports = True
        if in_ports:
            if stripped.endswith(");"):
                in_ports = False
            continue
        # function bodies
        if re.match(r"^function\b", stripped):
            in_function = True
        if in_function:
            if re.match(r"^endfunction\b", stripped):
                in_function = False
            continue

        tokens = tokenize(stripped)
        if not tokens:
            continue
        words = [t.text for t in tokens if t.kind == "name"]

        # block entry
        if block is None and not in_assign:
            if tokens[0].text in ("always_ff", "always_comb", "always_latch", "always"):
                block = tokens[0].text
                block_depth = words.count("begin") - words.count("end")
                block_lines = []
                statement_paren = statement_bracket = 0
                nba_seen = False
                if block_depth <= 0 and not stripped.endswith("begin") and ";" in stripped:
                    rest = stripped.split(")", 1)[-1] if "@" in stripped else stripped
                    body = tokenize(rest)
                    block_lines.append((number, body))
                    finish_block(block)
                    block = None
                continue
            if tokens[0].text != "assign":
                continue
            in_assign = True
            assign_lines = []
            statement_paren = statement_bracket = 0

        # statements inside a block or an assign
        statement_start_paren = statement_paren
        statement_paren, statement_bracket = mark_exclusions(tokens, statement_paren,
                                                             statement_bracket)
        # the first <= at the top level of a statement in a clocked block is an assignment
        nonblocking = set()
        if block in ("always_ff", "always_latch", "always"):
            depth = statement_start_paren
            for index, token in enumerate(tokens):
                if token.text in ("(", "[", "{"):
                    depth += 1
                elif token.text in (")", "]", "}"):
                    depth -= 1
                elif token.text in (";", "begin", "end"):
                    nba_seen = False
                elif token.text == "=" and depth == 0:
                    nba_seen = True
                elif token.text == "<=" and depth == 0 and not nba_seen:
                    nonblocking.add(index)
                    nba_seen = True
        skip = (SKIP_WORDS.search(stripped) or DECLARATION.match(stripped)
                or re.match(r"^(end\s+else\s+)?if\s*\(\s*!\s*rst_n\s*\)", stripped)
                or stripped.startswith("."))
        if not skip:
            mutation = mutations(tokens, stripped, nonblocking)
            if mutation is not None:
                operator, new = mutation
                indent = original[:len(original) - len(original.lstrip())]
                found.append({"file": relative, "line": number, "kind": None,
                              "old": original.strip(), "new": new.strip(), "operator": operator,
                              "indent": indent})
                if original.strip() != text.strip():
                    # a trailing comment stays on the mutated line
                    comment = original.strip()[len(text.strip()):]
                    found[-1]["new"] = new.strip() + comment

        if in_assign:
            assign_lines.append((number, tokens))
            if stripped.endswith(";") and statement_paren <= 0:
                block_lines = assign_lines
                finish_block("assign")
                in_assign = False
            continue

        block_lines.append((number, tokens))
        block_depth += words.count("begin") - words.count("end")
        if block_depth <= 0 and (words.count("end") or stripped.endswith(";")):
            finish_block(block)
            block = None

    for entry in found:
        if entry["kind"] is None:
            entry["kind"] = "datapath"
        entry.setdefault("assigned", [])
    return found


def unit_of(path):
    for pattern, unit, test in UNITS:
        if fnmatch.fnmatchcase(path.name, pattern + ".sv") or fnmatch.fnmatchcase(path.name, pattern):
            return unit, test
    raise SystemExit(f"no unit for {path}")


def unit_files():
    files = []
    for folder in FOLDERS:
        for path in sorted((ROOT / folder).glob("*.sv")):
            if path.name.endswith("_chk.sv"):
                continue
            files.append(path)
    return files


def changed_lines(relative, revision):
    # lines of the working file that git diff marks as added since the revision
    known = subprocess.run(["git", "cat-file", "-e", f"{revision}:{relative}"], cwd=ROOT,
                           capture_output=True)
    if known.returncode != 0:
        return set(range(1, len((ROOT / relative).read_text().splitlines()) + 1))
    diff = subprocess.run(["git", "diff", "--no-ext-diff", "--no-color", "--diff-algorithm=myers",
                           "--unified=0", revision, "--", relative],
                          cwd=ROOT, capture_output=True, text=True, check=True).stdout
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        start, count = int(match.group(1)), int(match.group(2) or 1)
        lines.update(range(start, start + count))
    return lines


def retired_ids():
    # a row that left the table keeps its id, so ids are taken from the table's whole history
    history = subprocess.run(["git", "log", "--format=", "--patch", "--", TABLE.relative_to(ROOT)],
                             cwd=ROOT, capture_output=True, text=True, check=True).stdout
    return [int(number) for number in re.findall(r"^[-+]M(\d+)\t", history, re.MULTILINE)]


def read_table():
    if not TABLE.exists():
        return []
    with open(TABLE, newline="") as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def main():
    parser = argparse.ArgumentParser(description="Draw the lines for one-line RTL mutants.")
    parser.add_argument("--append", type=int, default=0,
                        help="add this many rows to an existing table, half of each kind")
    parser.add_argument("--control", type=int, default=None, metavar="N",
                        help="control rows of an appended draw, half of them if not given")
    parser.add_argument("--files", nargs="+", default=[], metavar="PATTERN[:REGEX]",
                        help="draw only from files whose path matches one of these patterns, "
                        "and from a pattern with a regular expression only the lines of "
                        "statements that assign a matching name")
    parser.add_argument("--since", metavar="REV",
                        help="draw only from lines added or changed since this revision, "
                        "and from every line of a file that it does not hold")
    parser.add_argument("--weighted", action="store_true",
                        help="give each row to the unit whose share of the table is furthest "
                        "below its share of the candidate lines")
    parser.add_argument("--list", action="store_true", help="print every candidate line and stop")
    args = parser.parse_args()

    selections = []
    for argument in args.files:
        pattern, _, expression = argument.partition(":")
        selections.append((pattern, re.compile(expression) if expression else None))

    if args.since:
        verify = subprocess.run(["git", "rev-parse", "--verify", "--quiet",
                                 f"{args.since}^{{commit}}"], cwd=ROOT, capture_output=True)
        if verify.returncode != 0:
            print(f"--since {args.since} names no commit")
            return 1
    changed = {}

    def selected(relative, entry):
        if not selections:
            return True
        for pattern, expression in selections:
            if not fnmatch.fnmatchcase(relative, pattern):
                continue
            if expression is None or any(expression.search(name) for name in entry["assigned"]):
                return True
        return False

    def chosen(relative, entry):
        if not selected(relative, entry):
            return False
        if args.since and relative not in changed:
            changed[relative] = changed_lines(relative, args.since)
        return not args.since or entry["line"] in changed[relative]

    pool, lines_of_unit, unit_of_file = [], {}, {}
    for path in unit_files():
        relative = path.relative_to(ROOT).as_posix()
        unit, test = unit_of(path)
        unit_of_file[relative] = unit
        for entry in candidates(path):
            lines_of_unit[unit] = lines_of_unit.get(unit, 0) + 1
            if chosen(relative, entry):
                entry["unit"], entry["test"] = unit, test
                pool.append(entry)
    kinds = [entry["kind"] for entry in pool]
    print(f"pool of {len(pool)} lines, {kinds.count('control')} control and "
          f"{kinds.count('datapath')} datapath", file=sys.stderr)
    if args.list:
        for entry in pool:
            print(f"{entry['file']}:{entry['line']}\t{entry['kind']}\t{entry['operator']}\t"
                  f"{entry['old']}\t{entry['new']}")
        return 0

    rows = read_table()
    if rows and not args.append:
        print(f"{TABLE.relative_to(ROOT)} exists; the first draw runs once, use --append")
        return 1
    wanted = {"control": CONTROL_LINES, "datapath": DATAPATH_LINES}
    if args.append:
        control = args.append - args.append // 2 if args.control is None else args.control
        if not 0 <= control <= args.append:
            print(f"--control {control} is outside 0 to {args.append}")
            return 1
        wanted = {"control": control, "datapath": args.append - control}
    taken = {(row["file"], row["old"]) for row in rows}
    pool = [entry for entry in pool if (entry["file"], entry["old"]) not in taken]

    # one shuffle of the whole pool, from the fixed random source
    keys = [f"{entry['file']}:{entry['line']}" for entry in pool]
    shuffled = subprocess.run(["shuf", f"--random-source={RANDOM_SOURCE}"],
                              input="\n".join(keys) + "\n", capture_output=True, text=True,
                              check=True).stdout.split()
    by_key = dict(zip(keys, pool))
    order = [by_key[key] for key in shuffled]

    # every unit with its own test gets a line first, then the shuffle fills the rest
    unit_tests = {path.name for path in (ROOT / "dv" / "unit").iterdir() if path.is_dir()}
    drawn = []
    if not args.append:
        units_seen = []
        for entry in order:
            if entry["test"] in unit_tests and entry["unit"] not in units_seen:
                units_seen.append(entry["unit"])
        for unit in units_seen:
            for entry in order:
                if entry["unit"] == unit and wanted[entry["kind"]] > 0 and entry not in drawn:
                    drawn.append(entry)
                    wanted[entry["kind"]] -= 1
                    break
    if args.weighted:
        # Each row goes to the unit whose rows fall furthest below its share of the candidate
        # lines, ties to the unit that comes first in the shuffle, and takes that unit's next line
        # of a wanted kind in shuffle order.
        rows_of_unit = {}
        for row in rows:
            unit = unit_of_file.get(row["file"], unit_of(ROOT / row["file"])[0])
            rows_of_unit[unit] = rows_of_unit.get(unit, 0) + 1
        total_rows = len(rows) + args.append
        total_lines = sum(lines_of_unit.values())
        first_seen = {}
        for position, entry in enumerate(order):
            first_seen.setdefault(entry["unit"], position)
        while sum(wanted.values()):
            open_units = {entry["unit"] for entry in order
                          if entry not in drawn and wanted[entry["kind"]] > 0}
            if not open_units:
                break
            unit = max(open_units, key=lambda name: (
                total_rows * lines_of_unit[name] / total_lines - rows_of_unit.get(name, 0),
                -first_seen[name]))
            entry = next(entry for entry in order if entry["unit"] == unit
                         and entry not in drawn and wanted[entry["kind"]] > 0)
            drawn.append(entry)
            wanted[entry["kind"]] -= 1
            rows_of_unit[unit] = rows_of_unit.get(unit, 0) + 1
    for entry in order:
        if sum(wanted.values()) == 0:
            break
        if entry not in drawn and wanted[entry["kind"]] > 0:
            drawn.append(entry)
            wanted[entry["kind"]] -= 1
    if sum(wanted.values()):
        print(f"not enough candidate lines: {wanted} short")
        return 1

    drawn.sort(key=lambda entry: (entry["file"], entry["line"]))
    first = max([int(row["id"][1:]) for row in rows] + retired_ids(), default=0) + 1
    for number, entry in enumerate(drawn, start=first):
        rows.append({"id": f"M{number:02d}", "file": entry["file"], "line": str(entry["line"]),
                     "kind": entry["kind"], "old": entry["old"], "new": entry["new"],
                     "test": entry["test"], "status": ""})
    with open(TABLE, "w", newline="") as handle:
        handle.write(NOTE + "\n")
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(drawn)} rows written to {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
