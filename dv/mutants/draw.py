#!/usr/bin/env python3
"""Draw the one-line RTL faults of the mutant table."""
import argparse
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
SEED = "banbury-jb mutants"
PER_CLASS = 15
COLUMNS = ["id", "file", "line", "unit", "class", "old", "new", "test", "status"]
HEADER = [
    "# Deliberate test bugs. Every row is a one-line fault that dv/mutants/run.py",
    "# applies to a copy of the RTL to check that a unit test catches it. None of",
    "# them is ever part of the product. See dv/mutants/README.rst.",
]

# Units of the design, including those whose tests have not landed yet
UNITS = ["bby_align", "bby_cdc", "bby_cellmgr", "bby_csr", "bby_playout", "bby_ram_sp",
         "bby_reorder", "bby_rx_parse", "bby_src", "bby_unpack", "bby_window"]
SKIPPED_FILES = {"bby_pkg.sv", "bby_top.sv"}

KEYWORDS = set("""
always always_comb always_ff always_latch and assign automatic begin bit break byte case casex casez
const continue default do else end endcase endfunction endgenerate endmodule endtask enum for foreach
forever function generate genvar if iff import initial inout input int integer localparam logic
longint module negedge or output packed parameter posedge priority reg repeat return shortint signed
static struct task typedef union unique unique0 unsigned var void while wire inside
""".split())

DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|byte|int|integer|shortint|longint|genvar|localparam|parameter|input|"
    r"output|inout|var|typedef|automatic|static|const|import)\b")
USER_DECLARATION = re.compile(
    r"^(?P<type>[A-Za-z_]\w*(::\w+)?)\s*(\[[^\]]*\]\s*)*[A-Za-z_]\w*\s*(\[[^\]]*\]\s*)*(,|;|=[^=])")
ASSERTION = re.compile(r"\b(assert|assume|cover|property|sequence|restrict)\b|\$(error|fatal|warning|info|display)")
RESET_TEST = re.compile(r"^(end\s+)?(else\s+)?if\s*\(\s*!\s*rst\w*\s*\)")
ASSIGN_OPERATOR = re.compile(r"\s*(<=|=|\+=|-=|\|=|&=|\^=)(?!=)")
CONTROL_WORDS = {
    "state", "enable", "en", "valid", "ready", "ack", "req", "request", "grant", "fire", "busy", "push",
    "pop", "start", "stop", "done", "flush", "stall", "pending", "active", "clear", "load", "accept", "hold", "block", "drop", "take", "last", "first", "issue", "go", "tick", "strobe",
    "error", "overflow", "underflow", "wrap", "hit", "match", "found", "running", "stopped", "idle",
    "write", "read", "select", "sel", "armed", "lock", "locked", "open", "closed", "late", "early",
}


def balanced_end(text, start):
    """Index after the bracket group that opens at start, or -1."""
    level = 0
    for i in range(start, len(text)):
        if text[i] in "([{":
            level += 1
        elif text[i] in ")]}":
            level -= 1
            if level == 0:
                return i + 1
    return -1


def assignment_end(text):
    """Index after the assignment operator when text starts with one, else 0."""
    i = len(text) - len(text.lstrip())
    keyword = re.match(r"assign\s+", text[i:])
    if keyword:
        i += keyword.end()
    if text[i:i + 1] == "{":
        i = balanced_end(text, i)
    else:
        name = re.match(r"[A-Za-z_]\w*", text[i:])
        if not name:
            return 0
        i += name.end()
        while i >= 0:
            rest = re.match(r"\s*(\[|\.[A-Za-z_])", text[i:])
            if not rest:
                break
            if rest.group(1) == "[":
                i = balanced_end(text, i + rest.end() - 1)
            else:
                i += rest.end() + re.match(r"\w*", text[i + rest.end():]).end()
    if i < 0:
        return 0
    operator = ASSIGN_OPERATOR.match(text, i)
    return operator.end() if operator else 0


def code_of(lines):
    """Comment-free text of each line, same columns as the source."""
    out = []
    in_block = False
    for line in lines:
        text = []
        i = 0
        while i < len(line):
            if in_block:
                end = line.find("*/", i)
                if end < 0:
                    text.append(" " * (len(line) - i))
                    i = len(line)
                else:
                    text.append(" " * (end + 2 - i))
                    i = end + 2
                    in_block = False
            elif line.startswith("//", i):
                break
            elif line.startswith("/*", i):
                in_block = True
            elif line[i] == '"':
                end = line.find('"', i + 1)
                end = len(line) - 1 if end < 0 else end
                text.append(line[i:end + 1])
                i = end + 1
            else:
                text.append(line[i])
                i += 1
        out.append("".join(text).rstrip())
    return out


def depth_change(text, opening="([{", closing=")]}"):
    return sum(text.count(c) for c in opening) - sum(text.count(c) for c in closing)


def synthesized_lines(lines):
    """Yield (number, code) of lines that hold synthesizable statements."""
    code = code_of(lines)
    branches = []
    mode = None
    depth = 0
    constant_function = False
    for number, text in enumerate(code, 1):
        stripped = text.strip()

        # Preprocessor
        directive = re.match(r"^`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", stripped)
        if directive:
            kind, name = directive.groups()
            if kind in ("ifdef", "ifndef"):
                live = not (name == "SYNTHESIS" and kind == "ifndef")
                branches.append((name, kind, live))
            elif kind == "else" and branches:
                name, opened, live = branches[-1]
                if name == "SYNTHESIS":
                    live = not live
                branches[-1] = (name, opened, live)
            elif kind == "endif" and branches:
                branches.pop()
            continue
        if not all(live for _, _, live in branches) or not stripped:
            continue

        # Macro calls such as the assertion macros run to their closing parenthesis
        if mode == "macro":
            depth += depth_change(stripped)
            if depth <= 0:
                mode = None
            continue
        if stripped.startswith("`"):
            if mode is None and re.match(r"^`[A-Za-z_]\w*\s*\(", stripped):
                depth = depth_change(stripped)
                if depth > 0:
                    mode = "macro"
            continue

        # Headers, declarations and assertions run to their closing semicolon
        if mode is None:
            if re.match(r"^(module|interface|package)\b", stripped):
                mode = "header"
                signature = ""
            elif re.match(r"^\w+\s*#\s*\(", stripped):
                mode = "parameters"
            elif re.match(r"^(function|task)\b", stripped):
                mode = "function"
                signature = ""
            elif DECLARATION.match(stripped) or ASSERTION.search(stripped):
                mode = "statement"
            elif (USER_DECLARATION.match(stripped) and not assignment_end(stripped)
                  and USER_DECLARATION.match(stripped).group("type") not in KEYWORDS):
                mode = "statement"
            elif re.match(r"^\w+\s*:\s*$", stripped) or re.match(r"^\w+\s*:\s*(assert|assume|cover)", stripped):
                continue
            depth = 0
        if mode in ("function", "header"):
            signature += " " + stripped
        if mode == "header":
            depth += depth_change(stripped)
            if depth <= 0 and stripped.endswith(";") and ("(" not in signature or stripped.endswith(");")):
                mode = None
            continue
        if mode == "parameters":
            depth += depth_change(stripped)
            if depth <= 0 or re.match(r"^\)\s*\w+\s*\(", stripped):
                mode = None
            continue
        if mode is not None:
            depth += depth_change(stripped)
            if depth <= 0 and stripped.endswith(";"):
                if mode == "function":
                    arguments = re.search(r"\((.*)\)\s*;", signature)
                    types = re.findall(r"(?:^|,)\s*(?:input\s+)?(\w+)", arguments.group(1)) if arguments else []
                    constant_function = all(t in ("int", "integer") for t in types)
                mode = None
            continue

        # Constant functions (no arguments or only integers) only shape the structure
        if constant_function:
            if stripped.startswith("endfunction"):
                constant_function = False
            continue

        if re.match(r"^(for|while|foreach|repeat)\b", stripped) or RESET_TEST.match(stripped):
            continue
        yield number, text


def is_signal(code, match):
    name = match.group(0)
    before = code[:match.start()].rstrip()
    after = code[match.end():].lstrip()
    if name in KEYWORDS or not re.search(r"[a-z]", name) or re.search(r"_[te]$", name):
        return False
    if before.endswith(("'", ".", "::", "$", "`")) or after.startswith(("(", "'", "::")):
        return False
    return not re.match(r"\d", name)


def has_signal(code):
    return any(is_signal(code, m) for m in re.finditer(r"(?<![\w'$`])[A-Za-z_]\w*", code))


def enclosing_group(code, position):
    """Text of the innermost (), [] or {} around position, or None at top level."""
    stack = []
    for i, c in enumerate(code[:position]):
        if c in "([{":
            stack.append(i)
        elif c in ")]}" and stack:
            stack.pop()
    if not stack:
        return None
    start = stack[-1]
    level = 0
    for i in range(start, len(code)):
        if code[i] in "([{":
            level += 1
        elif code[i] in ")]}":
            level -= 1
            if level == 0:
                return code[start:i + 1]
    return code[start:]


def leading_assignment(code):
    """Index just past the assignment operator of the line's statement, or 0."""
    rest = code.lstrip()
    offset = len(code) - len(rest)
    while True:
        prefix = re.match(r"^(end\b\s*|else\b\s*|begin\b\s*(:\s*\w+\s*)?|default\s*:(?!:)\s*|"
                          r"[\w'(),\s]+:(?!:)\s*)", rest)
        condition = re.match(r"^if\s*\(", rest)
        if condition:
            level = 0
            for i in range(condition.end() - 1, len(rest)):
                level += {"(": 1, ")": -1}.get(rest[i], 0)
                if level == 0:
                    break
            else:
                return 0
            skip = i + 1
        elif prefix and prefix.end() > 0 and not assignment_end(rest):
            skip = prefix.end()
        else:
            break
        rest = rest[skip:].lstrip()
        offset = len(code) - len(rest)
    end = assignment_end(rest)
    return offset + end if end else 0


def binary_at(code, start):
    """True when the operator at start has a left operand."""
    before = code[:start].rstrip()
    return bool(before) and (before[-1].isalnum() or before[-1] in "_)]}'")


def occurrences(code, pattern, assign_end):
    for match in re.finditer(pattern, code):
        if match.start() < assign_end:
            continue
        group = enclosing_group(code, match.start())
        scope = group if group is not None else code[assign_end:]
        if has_signal(scope):
            yield match


def negate_condition(code):
    match = re.match(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*)\(", code)
    if not match:
        return None
    level = 0
    for i in range(match.end() - 1, len(code)):
        level += {"(": 1, ")": -1}.get(code[i], 0)
        if level == 0:
            condition = code[match.end():i]
            if not has_signal(condition):
                return None
            return code[:match.end()] + "!(" + condition + ")" + code[i:]
    return None


def replace_with(pattern, replacement, binary=False):
    def operator(code, assign_end):
        for match in occurrences(code, pattern, assign_end):
            if binary and not binary_at(code, match.start()):
                continue
            text = replacement(match) if callable(replacement) else replacement
            return code[:match.start()] + text + code[match.end():]
        return None
    return operator


def literal(pattern, replacement):
    def operator(code, assign_end):
        for match in re.finditer(pattern, code):
            return code[:match.start()] + replacement + code[match.end():]
        return None
    return operator


def comparison_at_most(code, assign_end):
    return replace_with(r"(?<![<>=!])<=(?!=)", "<")(code, assign_end)


# Fault operators, tried in this order
OPERATORS = [
    ("== to !=", replace_with(r"(?<![=!<>])==(?!=)", "!=")),
    ("!= to ==", replace_with(r"!=(?!=)", "==")),
    ("< to <=", replace_with(r"(?<![<=])<(?![<=])", "<=")),
    ("<= to <", comparison_at_most),
    ("> to >=", replace_with(r"(?<![>=\-|])>(?![>=])", ">=")),
    (">= to >", replace_with(r"(?<![>])>=", ">")),
    ("&& to ||", replace_with(r"&&", "||")),
    ("|| to &&", replace_with(r"\|\|", "&&")),
    ("+ to -", replace_with(r"(?<![+'])\+(?![+:=])", "-", binary=True)),
    ("- to +", replace_with(r"(?<![-'])-(?![-:>=])", "+", binary=True)),
    ("condition negated", lambda code, assign_end: negate_condition(code)),
    ("1'b1 to 1'b0", literal(r"\b1'b1\b", "1'b0")),
    ("1'b0 to 1'b1", literal(r"\b1'b0\b", "1'b1")),
    ("bit index +1", replace_with(r"(?<=[\w\]])\[(\d+)\]", lambda m: f"[{int(m.group(1)) + 1}]")),
    ("~ removed", replace_with(r"~(?=\s*[\w(])", "")),
    ("! removed", replace_with(r"!(?=\s*[\w(])", "")),
    ("& to |", replace_with(r"(?<!&)&(?![&=])", "|", binary=True)),
    ("| to &", replace_with(r"(?<![|])\|(?![|=\-])", "&", binary=True)),
    ("^ to |", replace_with(r"(?<!~)\^(?![~=])", "|", binary=True)),
    (">> to <<", replace_with(r"(?<![>])>>(?![>=])", "<<")),
    ("<< to >>", replace_with(r"(?<![<])<<(?![<=])", ">>")),
]


def assigned_name(code, assign_end):
    if not assign_end:
        return ""
    target = re.sub(r"^\s*(end\s+)?(else\s+)?(if\s*\(.*\)\s*)?(assign\s+)?", "", code[:assign_end])
    match = re.match(r"\{?\s*([A-Za-z_]\w*)", target)
    return match.group(1) if match else ""


def classify(code, assign_end):
    stripped = code.strip()
    condition = re.match(r"^(end\s+)?(else\s+)?(if|case|unique\s+case|unique0\s+case|priority\s+case|casez)\b",
                         stripped)
    compare = re.search(r"==|!=|(?<![<>])<(?!<)|(?<![>\-|=])>(?!>)|&&|\|\||!|\?", code[assign_end:])
    name = re.sub(r"_(q|d|i|o|ni|n|r)$", "", assigned_name(code, assign_end))
    handshake = re.search(r"valid|ready|enable|state", name.lower())
    if condition or compare or handshake or name.lower().split("_")[-1] in CONTROL_WORDS:
        return "control"
    return "data"


def splice(line, code, new_code):
    """Carry the change from the comment-free code over to the source line."""
    start = 0
    while start < min(len(code), len(new_code)) and code[start] == new_code[start]:
        start += 1
    tail = 0
    while tail < min(len(code), len(new_code)) - start and code[-1 - tail] == new_code[-1 - tail]:
        tail += 1
    return line[:start] + new_code[start:len(new_code) - tail] + line[len(code) - tail:]


def candidates(path):
    lines = path.read_text().splitlines()
    for number, code in synthesized_lines(lines):
        assign_end = leading_assignment(code)
        for name, operator in OPERATORS:
            new_code = operator(code, assign_end)
            if new_code is not None and new_code != code:
                old = lines[number - 1].strip()
                new = splice(lines[number - 1], code, new_code).strip()
                if "\t" in old:
                    raise SystemExit(f"{path.name}:{number}: tab in line, cannot go into the table")
                yield number, old, new, name, classify(code, assign_end)
                break


def included_files(filelist, seen=None):
    seen = set() if seen is None else seen
    names = set()
    for line in filelist.read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        nested = re.match(r"^-[Ff]\s+(\S+)", line)
        if nested:
            target = (filelist.parent / nested.group(1)).resolve()
            if target not in seen:
                seen.add(target)
                names |= included_files(target, seen)
        elif not line.startswith(("-", "+")):
            names.add((filelist.parent / line).resolve())
    return names


def unit_of(path):
    """Unit named by the file, else the first unit whose testbench builds the module."""
    stem = path.stem
    owners = [u for u in UNITS + [d.name for d in (ROOT / "dv" / "unit").iterdir()]
              if stem == u or stem.startswith(u + "_")]
    if owners:
        return max(owners, key=len)
    instance = re.compile(rf"^\s*{stem}\s*(#|[A-Za-z_])", re.M)
    listing, building = [], []
    for filelist in sorted((ROOT / "dv" / "unit").glob("*/files.f")):
        files = included_files(filelist)
        if path.resolve() in files:
            listing.append(filelist.parent.name)
            if any(f != path.resolve() and f.exists() and instance.search(f.read_text()) for f in files):
                building.append(filelist.parent.name)
    if not listing:
        raise SystemExit(f"{path.name}: no unit owns or includes this file")
    return (building or listing)[0]


def read_table(path):
    rows = []
    for line in path.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields == COLUMNS:
            continue
        if len(fields) != len(COLUMNS):
            raise SystemExit(f"{path}: cannot parse row: {line}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def changed_lines(revision, relative):
    """Line numbers of the file that git counts as added or changed since the revision."""
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", relative], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start, length = int(match.group(1)), int(match.group(2) or "1")
        lines.update(range(start, start + length))
    return lines


def shuffle(keys, count, seed):
    # A repeated seed string makes shuf pick in clusters, so we feed it a hash chain of the seed instead
    with tempfile.TemporaryDirectory() as folder:
        source = Path(folder) / "random"
        with open(source, "wb") as handle:
            for counter in range(1 << 15):
                handle.write(hashlib.sha256(f"{seed}:{counter}".encode()).digest())
        keys_file = Path(folder) / "keys"
        keys_file.write_text("\n".join(keys) + "\n")
        result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}", str(keys_file)],
                                capture_output=True, text=True, check=True)
    return result.stdout.split()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=Path, default=TABLE, help="table to write")
    parser.add_argument("--files", nargs="*", help="RTL files to draw from (default: every unit file)")
    parser.add_argument("--count", type=int, default=PER_CLASS, help="lines per class")
    parser.add_argument("--control", type=int, help="control lines, when they differ from --count")
    parser.add_argument("--data", type=int, help="data lines, when they differ from --count")
    parser.add_argument("--seed", default=SEED, help="text whose hash chain is the random source of shuf")
    parser.add_argument("--add", action="store_true", help="append a later draw to an existing table")
    parser.add_argument("--list", action="store_true", help="print every candidate and stop")
    parser.add_argument("--since", help="draw only from lines added or changed since this git revision")
    args = parser.parse_args()

    if args.files:
        files = [Path(f).resolve() for f in args.files]
    else:
        files = sorted(p for p in (ROOT / "rtl").glob("bby_*.sv") if p.name not in SKIPPED_FILES)

    existing = []
    if args.out.exists():
        if not args.add:
            raise SystemExit(f"{args.out} exists: the table is drawn once, later draws use --add")
        existing = read_table(args.out)
    elif args.add:
        raise SystemExit(f"{args.out} does not exist, nothing to add to")
    taken = {(row["file"], row["old"]) for row in existing}

    # Candidate lines
    pool = {}
    for path in files:
        relative = path.relative_to(ROOT).as_posix()
        unit = unit_of(path)
        fresh = changed_lines(args.since, relative) if args.since else None
        for number, old, new, operator, kind in candidates(path):
            if (relative, old) in taken or (fresh is not None and number not in fresh):
                continue
            pool[f"{relative}:{number}"] = dict(file=relative, line=str(number), unit=unit, kind=kind,
                                               old=old, new=new, operator=operator)
    if args.list:
        for key, entry in pool.items():
            print(f"{key}\t{entry['unit']}\t{entry['kind']}\t{entry['operator']}\t{entry['old']}\t=>\t{entry['new']}")
        return 0

    # One shuf per class
    drawn = []
    for kind in ("control", "data"):
        count = args.count if getattr(args, kind) is None else getattr(args, kind)
        if count == 0:
            continue
        keys = [key for key, entry in pool.items() if entry["kind"] == kind]
        if len(keys) < count:
            raise SystemExit(f"only {len(keys)} {kind} lines to draw {count} from")
        drawn += shuffle(keys, count, args.seed)

    # Rows, numbered after any earlier draw, removed rows included
    used = [int(row["id"].lstrip("M")) for row in existing]
    if args.out.exists():
        used += [int(n) for n in re.findall(r"^#.*?\bM(\d+)\b", args.out.read_text(), re.M)]
    first = 1 + max(used, default=0)
    picked = sorted((pool[key] for key in drawn), key=lambda e: (e["file"], int(e["line"])))
    rows = []
    for number, entry in enumerate(picked, first):
        rows.append([f"M{number:02d}", entry["file"], entry["line"], entry["unit"], entry["kind"],
                     entry["old"], entry["new"], f"dv/unit/{entry['unit']}/run.args", "drawn"])

    args.out.parent.mkdir(parents=True, exist_ok=True)
    if existing:
        with open(args.out, "a") as handle:
            handle.writelines("\t".join(row) + "\n" for row in rows)
    else:
        body = HEADER + ["\t".join(COLUMNS)] + ["\t".join(row) for row in rows]
        args.out.write_text("\n".join(body) + "\n")
    print(f"{len(rows)} rows written to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
