#!/usr/bin/env python3
"""Draw one-line RTL faults with shuf and append them to the mutant table.

Rows already in the table are never redrawn or changed. A unit's share of the
total is fixed in the first draw that finds its RTL, and a later draw adds rows
only where a unit holds fewer rows than that share. A draw with --since adds a
given number of rows over the lines that a revision of the tree did not have.
"""

import argparse
import datetime
import hashlib
import re
import subprocess
import sys
import tempfile
from dataclasses import dataclass
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ("id", "unit", "file", "line", "class", "operator", "old", "new", "test")
TOTAL = 30

# unit, its test list and the test named for its rows until a better one is found
UNITS = {
    "dof_csr": ("dv/axi/tests.list", "csr_registers"),
    "dof_ingest": ("dv/ingest/tests.list", "ingest_malformed"),
    "dof_pyr": ("dv/pyr/tests.list", "pyr_noise_75x37_l4"),
    "dof_grad": ("dv/grad/tests.list", "grad_noise_w11"),
    "dof_band": ("dv/band/tests.list", "band_sequence"),
    "dof_warp": ("dv/warp/tests.list", "warp_rows4"),
    "dof_solve": ("dv/solve/tests.list", "solve_random_k3_threshold"),
    "dof_sched": ("dv/sched/tests.list", "sched_96x64_l2_w9_k2"),
    "dof_post": ("dv/post/tests.list", ""),
    "dof_axi": ("dv/axi/tests.list", "axi_random_latency"),
    "dof_top": ("dv/tb/tests.list", ""),
}

OPERATORS = (
    "eq_ne",
    "lt_le",
    "add_sub",
    "and_or",
    "invert_condition",
    "constant_off_by_one",
    "swap_ternary",
    "shift_amount_bit",
)

TOKEN = re.compile(r"""
    (?P<space>\s+)
  | (?P<number>\d[\d_]*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+
      | '[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+
      | '[01xXzZ](?![\w$])
      | \d[\d_]*(?:\.\d+)?)
  | (?P<name>[A-Za-z_$`][\w$]*)
  | (?P<string>"(?:[^"\\]|\\.)*")
  | (?P<op><<<=|>>>=|<<<|>>>|===|!==|<<=|>>=|==|!=|<=|>=|<<|>>|&&|\|\||->|\+:|-:|::
      |\+\+|--|\+=|-=|\*=|/=|&=|\|=|\^=|~&|~\||~\^|\^~|\*\*|[-+*/%&|^~!<>=?:;,.()\[\]{}\#@'])
""", re.VERBOSE)

DECLARATION_WORDS = {
    "logic", "wire", "reg", "bit", "int", "integer", "byte", "shortint", "longint",
    "localparam", "parameter", "typedef", "input", "output", "inout", "import",
    "genvar", "struct", "enum", "module", "endmodule", "function", "endfunction",
    "task", "endtask", "package", "endpackage", "signed", "unsigned", "}",
}
STRUCTURE_WORDS = {
    "for", "foreach", "always_ff", "always", "always_latch", "always_comb",
    "initial", "final", "generate", "endgenerate",
}
ASSERTION_WORDS = {"assert", "assume", "cover", "property", "sequence", "$error",
                   "$fatal", "$display", "$warning", "$info"}
STATEMENT_WORDS = {"assign", "if", "else", "case", "unique", "priority", "return",
                   "begin", "end", "default", "endcase", "casez", "casex"}
EMPTY_WORDS = {"begin", "end", "else", "endcase", "default", "unique", "priority", ":", ";"}
CONTROL_PARTS = {
    "valid", "ready", "state", "count", "counter", "enable", "en", "busy", "done",
    "start", "last", "first", "pending", "full", "empty", "ptr", "pointer", "fire",
    "grant", "req", "request", "ack", "halt", "halted", "abort", "flush", "stall",
    "credit", "credits", "outstanding", "index", "idx", "slot", "iter", "iteration",
    "phase", "wait", "error", "irq", "interrupt", "sel", "select", "mode", "lock",
    "locked", "hold", "idle", "active", "push", "pop", "wrap", "clear", "emit",
    "issue", "issued", "release", "released", "seq", "frame", "ring", "head", "tail",
    "occupancy", "free", "present", "resident", "ok", "match", "hit", "stop", "run",
    "step", "turn", "fill", "drop", "accept", "accepted", "next", "cycle", "cycles",
    "timer", "watchdog", "pulse", "event", "status", "flag", "trigger", "row", "rows",
    "column", "columns", "level", "levels", "left", "remaining", "claimed", "unclaimed",
    "discard", "leave", "write", "read", "go", "enabled", "pass", "skip", "stage",
    "held", "taken", "take", "owner", "owned", "number",
}
DECLARATION = re.compile(r"[A-Za-z_]\w*(\s*::\s*\w+)?\s*(\[[^\]]*\]\s*)*[A-Za-z_]\w*\s*(\[[^\]]*\]\s*)*[;,=]")
RESET_CONDITION = re.compile(r"(end\s+else\s+)?if\s*\(\s*!\s*\w*(rst|reset)\w*\s*\)")
BOOLEAN_OPS = {"&&", "||", "!", "==", "!=", "<", ">", "<=", ">=", "===", "!=="}
ARITH_OPS = {"+", "-", "*", "<<", ">>", "<<<", ">>>", "**"}
EXPRESSION_OPS = BOOLEAN_OPS | ARITH_OPS | {"&", "|", "^", "~", "?"}
OPERAND_END = {"name", "number", ")", "]", "}"}


@dataclass
class Token:
    kind: str
    text: str
    start: int
    end: int
    level: int
    bracket: int
    assignment: bool = False
    label: bool = False
    width: bool = False


@dataclass
class Line:
    number: int
    text: str
    tokens: list
    logic: bool
    klass: str = ""
    reset: bool = False


def strip_comments(text):
    """Blank out comments, keeping every column in place."""
    out = []
    index = 0
    in_block = False
    in_string = False
    while index < len(text):
        pair = text[index:index + 2]
        char = text[index]
        if in_block:
            if pair == "*/":
                out.append("  ")
                index += 2
                in_block = False
                continue
            out.append("\n" if char == "\n" else " ")
        elif in_string:
            out.append(char)
            if char == "\\":
                out.append(text[index + 1:index + 2])
                index += 1
            elif char == '"':
                in_string = False
        elif pair == "//":
            while index < len(text) and text[index] != "\n":
                out.append(" ")
                index += 1
            continue
        elif pair == "/*":
            out.append("  ")
            index += 2
            in_block = True
            continue
        else:
            if char == '"':
                in_string = True
            out.append(char)
        index += 1
    return "".join(out)


def tokenize(code):
    tokens = []
    position = 0
    while position < len(code):
        match = TOKEN.match(code, position)
        if not match:
            tokens.append(("other", code[position], position, position + 1))
            position += 1
            continue
        kind = match.lastgroup
        if kind != "space":
            tokens.append((kind, match.group(), match.start(), match.end()))
        position = match.end()
    return tokens


def scan_file(path):
    """Tokenize one RTL file and mark which of its lines are logic lines."""
    raw_lines = path.read_text().splitlines()
    code_lines = strip_comments("\n".join(raw_lines)).split("\n")
    lines = []
    level = 0
    bracket = 0
    assigned = False
    open_ternary = 0
    synthesis_depth = 0
    in_declaration = False
    in_parameters = False
    blocks = 0
    reset_blocks = None
    for number, (raw, code) in enumerate(zip(raw_lines, code_lines), start=1):
        stripped = code.strip()
        in_reset = reset_blocks is not None

        # preprocessor, and assertion blocks hidden from synthesis
        if stripped.startswith("`"):
            words = stripped.split()
            if synthesis_depth:
                if words[0] in ("`ifdef", "`ifndef"):
                    synthesis_depth += 1
                elif words[0] == "`endif":
                    synthesis_depth -= 1
            elif words[:2] == ["`ifndef", "SYNTHESIS"]:
                synthesis_depth = 1
            lines.append(Line(number, raw, [], False))
            continue
        if synthesis_depth or not stripped:
            lines.append(Line(number, raw, [], False))
            continue

        scanned = tokenize(code)
        first = scanned[0][1] if scanned else ""
        if first in DECLARATION_WORDS and first not in ("}", "import", "signed", "unsigned"):
            in_declaration = True
        excluded = in_declaration or in_parameters

        # depth, assignment and label marks, carried across lines
        tokens = []
        for kind, text, start, end in scanned:
            token = Token(kind if kind != "op" else text, text, start, end, level, bracket)
            if text == "#" and level == 0 and not in_declaration:
                in_parameters = True
                excluded = True
            if text in ("(", "{"):
                level += 1
            elif text in (")", "}"):
                level -= 1
                token.level = level
                if in_parameters and level == 0:
                    in_parameters = False
            elif text == "[":
                bracket += 1
            elif text == "]":
                bracket -= 1
                token.bracket = bracket
            elif level == 0 and bracket == 0:
                if text in ("=", "<=") and not assigned:
                    token.assignment = True
                    assigned = True
                elif text == "?":
                    open_ternary += 1
                elif text == ":" and open_ternary:
                    open_ternary -= 1
                elif text == ":" and not assigned:
                    token.label = True
                elif text == ";":
                    assigned = False
                    open_ternary = 0
                    if in_declaration and first != "import":
                        in_declaration = False
            if kind == "name" and text in ("begin", "end", "else"):
                assigned = False
                open_ternary = 0
            if kind == "name" and text == "begin":
                blocks += 1
            elif kind == "name" and text == "end":
                blocks -= 1
                if reset_blocks is not None and blocks == reset_blocks:
                    reset_blocks = None
            tokens.append(token)
        if RESET_CONDITION.match(stripped):
            reset_blocks = blocks - 1 if words_end_with_begin(tokens) else None
            in_reset = True

        words = [token.text for token in tokens]
        label_names = {index for index in range(len(tokens) - 1)
                       if tokens[index].kind == "name" and tokens[index + 1].label}
        structural = all(word in EMPTY_WORDS or index in label_names
                         for index, word in enumerate(words))
        excluded = (
            excluded
            or first in DECLARATION_WORDS
            or first in STRUCTURE_WORDS
            or first == ")"
            or structural
            or any(word in ASSERTION_WORDS for word in words)
            or (first not in STATEMENT_WORDS and DECLARATION.match(stripped) is not None)
            or (len(tokens) >= 2 and tokens[0].kind == "name" and tokens[1].kind == "name"
                and first not in STATEMENT_WORDS)
            or (first == "." and not any(word in EXPRESSION_OPS for word in words))
        )
        mark_widths(tokens)
        line = Line(number, raw, tokens, not excluded, reset=in_reset)
        if line.logic:
            line.klass = classify(tokens)
        lines.append(line)
    return lines


def mark_widths(tokens):
    """Mark the tokens of a cast width such as (LOG_W + 2)'(value), which no fault touches."""
    for index, token in enumerate(tokens):
        if token.text != "(":
            continue
        close = matching(tokens, index)
        if close is not None and close + 1 < len(tokens) and tokens[close + 1].text == "'":
            for inner in tokens[index:close + 1]:
                inner.width = True


def words_end_with_begin(tokens):
    return bool(tokens) and tokens[-1].text == "begin"


def candidate(line):
    """A logic line that gets faults: the reset branch itself is left alone, and so are
    datapath reset values, which nothing reads before the first load."""
    if not line.logic or (line.reset and line.klass == "data"):
        return False
    if RESET_CONDITION.match(line.text.strip()):
        return False
    return bool(operator_sites(line))


def name_parts(text):
    return [part for part in re.split(r"[_.$]", text.lower()) if part]


def classify(tokens):
    words = [token.text for token in tokens]
    if words and words[0] in ("if", "case", "unique", "priority") or "if" in words:
        return "control"
    assignment = next((index for index, token in enumerate(tokens) if token.assignment), None)
    if assignment is not None:
        target = [token.text for token in tokens[:assignment] if token.kind == "name"
                  and token.text != "assign"]
        for name in target:
            if any(part in CONTROL_PARTS or part.rstrip("s") in CONTROL_PARTS
                   for part in name_parts(name)):
                return "control"
        right = words[assignment + 1:]
    else:
        right = words
    if any(word in BOOLEAN_OPS for word in right) and not any(word in ARITH_OPS for word in right):
        return "control"
    return "data"


# operators: each returns a list of (start, end, replacement) edits per site

def binary(tokens, index):
    return index > 0 and tokens[index - 1].kind in OPERAND_END


def comparison(token):
    return not token.assignment


def sites_eq_ne(tokens):
    swap = {"==": "!=", "!=": "=="}
    return [[(token.start, token.end, swap[token.text])] for token in tokens if token.text in swap]


def sites_lt_le(tokens):
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    sites = []
    for token in tokens:
        if token.text in swap and comparison(token):
            sites.append([(token.start, token.end, swap[token.text])])
    return sites


def sites_add_sub(tokens):
    swap = {"+": "-", "-": "+"}
    sites = []
    for index, token in enumerate(tokens):
        if token.text in swap and token.bracket == 0 and binary(tokens, index):
            sites.append([(token.start, token.end, swap[token.text])])
    return sites


def sites_and_or(tokens):
    swap = {"&&": "||", "||": "&&", "&": "|", "|": "&"}
    sites = []
    for index, token in enumerate(tokens):
        if token.text in swap and binary(tokens, index):
            sites.append([(token.start, token.end, swap[token.text])])
    return sites


def matching(tokens, index):
    depth = 0
    for other in range(index, len(tokens)):
        if tokens[other].text in ("(", "[", "{"):
            depth += 1
        elif tokens[other].text in (")", "]", "}"):
            depth -= 1
            if depth == 0:
                return other
    return None


def sites_invert_condition(tokens):
    sites = []
    for index, token in enumerate(tokens[:-1]):
        if token.text == "if" and tokens[index + 1].text == "(":
            close = matching(tokens, index + 1)
            if close is not None:
                sites.append([(tokens[index + 1].end, tokens[index + 1].end, "!("),
                              (tokens[close].start, tokens[close].start, ")")])
    return sites


def bump(text):
    """The constant one off, or None where it has no plain value."""
    if text in ("'0", "'1"):
        return "'1" if text == "'0" else "'0"
    match = re.fullmatch(r"(\d[\d_]*)?'([sS]?)([bBoOdDhH])([0-9a-fA-F_]+)", text)
    if match:
        width_text, signed, base, digits = match.groups()
        radix = {"b": 2, "o": 8, "d": 10, "h": 16}[base.lower()]
        value = int(digits.replace("_", ""), radix)
        width = int(width_text.replace("_", "")) if width_text else 32
        new = value + 1 if value + 1 < (1 << width) else value - 1
        if radix == 2:
            body = format(new, "b").zfill(len(digits.replace("_", "")))
        elif radix == 8:
            body = format(new, "o")
        elif radix == 16:
            body = format(new, "x")
        else:
            body = str(new)
        return f"{width_text or ''}'{signed}{base}{body}"
    if re.fullmatch(r"\d[\d_]*", text):
        return str(int(text.replace("_", "")) + 1)
    return None


def sites_constant_off_by_one(tokens):
    sites = []
    for index, token in enumerate(tokens):
        if token.kind != "number" or token.bracket:
            continue
        following = tokens[index + 1].text if index + 1 < len(tokens) else ""
        if following in ("'", "{") or (following in (":", ",") and token.level == 0
                                       and not any(other.assignment for other in tokens[:index])):
            continue
        replacement = bump(token.text)
        if replacement and replacement != token.text:
            sites.append([(token.start, token.end, replacement)])
    return sites


def depth_of(token):
    return token.level + token.bracket


def sites_swap_ternary(tokens):
    sites = []
    for index, token in enumerate(tokens):
        if token.text != "?":
            continue
        depth = depth_of(token)

        # the colon of this ternary, past any nested one
        nested = 0
        colon = None
        for other in range(index + 1, len(tokens)):
            current = tokens[other]
            if depth_of(current) < depth:
                break
            if depth_of(current) == depth and current.text == "?":
                nested += 1
            elif depth_of(current) == depth and current.text == ":":
                if not nested:
                    colon = other
                    break
                nested -= 1
        if colon is None or colon == index + 1:
            continue

        # the false arm ends at its enclosing bracket, a comma or the semicolon
        end = None
        nested = 0
        for other in range(colon + 1, len(tokens)):
            current = tokens[other]
            if depth_of(current) < depth:
                end = other
                break
            if depth_of(current) == depth:
                if current.text == "?":
                    nested += 1
                elif current.text == ":" and nested:
                    nested -= 1
                elif current.text in (",", ";", ":"):
                    end = other
                    break
        if end is None or end == colon + 1:
            continue
        first = (tokens[index + 1].start, tokens[colon - 1].end)
        second = (tokens[colon + 1].start, tokens[end - 1].end)
        sites.append([(first, second)])
    return sites


def sites_shift_amount_bit(tokens):
    sites = []
    for index, token in enumerate(tokens[:-1]):
        if token.text not in ("<<", ">>", "<<<", ">>>") or not binary(tokens, index):
            continue
        amount = tokens[index + 1]
        following = tokens[index + 2].text if index + 2 < len(tokens) else ""
        if amount.kind == "number" and following != "'":
            match = re.fullmatch(r"\d[\d_]*", amount.text)
            if match:
                value = int(amount.text.replace("_", ""))
                if value:
                    sites.append([(amount.start, amount.end, str(value & (value - 1)))])
        elif amount.kind == "name" and following not in ("(", "[", ".", "::", "'"):
            sites.append([(amount.start, amount.end, f"({amount.text} & ~1)")])
    return sites


SITE_FINDERS = {
    "eq_ne": sites_eq_ne,
    "lt_le": sites_lt_le,
    "add_sub": sites_add_sub,
    "and_or": sites_and_or,
    "invert_condition": sites_invert_condition,
    "constant_off_by_one": sites_constant_off_by_one,
    "swap_ternary": sites_swap_ternary,
    "shift_amount_bit": sites_shift_amount_bit,
}


def apply_site(text, site):
    """Apply one site's edits to the raw line text."""
    if len(site) == 1 and isinstance(site[0][0], tuple):
        (first_start, first_end), (second_start, second_end) = site[0]
        return (text[:first_start] + text[second_start:second_end] + text[first_end:second_start]
                + text[first_start:first_end] + text[second_end:])
    for start, end, replacement in sorted(site, key=lambda edit: edit[0], reverse=True):
        text = text[:start] + replacement + text[end:]
    return text


def operator_sites(line):
    found = {}
    tokens = [token for token in line.tokens if not token.width]
    for name in OPERATORS:
        sites = [site for site in SITE_FINDERS[name](tokens)
                 if apply_site(line.text, site).strip() != line.text.strip()]
        if sites:
            found[name] = sites
    return found


def unit_files(unit):
    files = sorted(ROOT.glob(f"rtl/{unit}.sv")) + sorted(ROOT.glob(f"rtl/{unit}_*.sv"))
    return [path for path in files if not path.name.endswith("_pkg.sv")]


def read_table(path=TABLE):
    rows = []
    if not path.exists():
        return rows
    for text in path.read_text().splitlines():
        if not text or text.startswith("#") or text.startswith("id\t"):
            continue
        fields = text.split("\t")
        if len(fields) != len(COLUMNS):
            raise ValueError(f"{path.name}: row with {len(fields)} fields: {text}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def random_source(key, folder):
    """A fixed byte stream for shuf, made from the seed and the purpose."""
    path = Path(folder) / hashlib.sha1(key.encode()).hexdigest()
    with path.open("wb") as stream:
        for block in range(2048):
            stream.write(hashlib.sha256(f"{key}:{block}".encode()).digest())
    return path


def shuffle(items, count, key, folder):
    if count <= 0 or not items:
        return []
    source = random_source(key, folder)
    completed = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(items) + "\n", stdout=subprocess.PIPE, text=True, check=True)
    return completed.stdout.splitlines()


def apportion(total, weights):
    """Largest-remainder split of total in proportion to the weights."""
    whole = sum(weights.values())
    if not whole:
        return {key: 0 for key in weights}
    exact = {key: total * weight / whole for key, weight in weights.items()}
    shares = {key: int(value) for key, value in exact.items()}
    order = sorted(weights, key=lambda key: (-(exact[key] - shares[key]), -weights[key], key))
    for key in order[:total - sum(shares.values())]:
        shares[key] += 1
    return shares


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--total", type=int, default=TOTAL)
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--date", default=datetime.date.today().isoformat())
    parser.add_argument("--list", action="store_true",
                        help="print every unit's logic and candidate lines and stop")
    parser.add_argument("--since", metavar="REVISION",
                        help="draw only over lines that the file did not hold at this revision")
    parser.add_argument("--rows", type=int, default=5,
                        help="rows drawn with --since, the larger half of them control")
    arguments = parser.parse_args()
    if arguments.since:
        return draw_new_lines(arguments)

    existing = read_table(arguments.table)
    taken = {(row["file"], row["old"]) for row in existing}

    # candidate lines per unit and class
    logic = {}
    candidates = {}
    for unit in UNITS:
        files = unit_files(unit)
        if not files:
            continue
        logic[unit] = 0
        candidates[unit] = {"control": [], "data": []}
        for path in files:
            relative = str(path.relative_to(ROOT))
            for line in scan_file(path):
                if not line.logic:
                    continue
                logic[unit] += 1
                if (relative, line.text.strip()) in taken or "\t" in line.text:
                    continue
                if candidate(line):
                    candidates[unit][line.klass].append(f"{relative}:{line.number:05d}")
    if arguments.list:
        for unit in logic:
            print(f"{unit:12} logic {logic[unit]:5}  control {len(candidates[unit]['control']):5}"
                  f"  data {len(candidates[unit]['data']):5}")
        return 0

    # shares: fixed in a unit's first draw, so later draws only refill rows that left
    fixed = recorded_shares(arguments.table)
    fresh = apportion(arguments.total, logic)
    fresh_control = apportion(arguments.total // 2, {
        unit: fresh[unit] / 2 + len(candidates[unit]["control"]) / (
            1 + 1000 * (len(candidates[unit]["control"]) + len(candidates[unit]["data"])))
        for unit in logic})
    shares = {unit: fixed.get(unit, (fresh_control[unit], fresh[unit] - fresh_control[unit]))
              for unit in logic}
    held = {unit: [row for row in existing if row["unit"] == unit] for unit in logic}
    plan = {}
    for unit in logic:
        have_control = sum(row["class"] == "control" for row in held[unit])
        have_data = len(held[unit]) - have_control
        control = max(0, shares[unit][0] - have_control)
        data = max(0, shares[unit][1] - have_data)
        if data > len(candidates[unit]["data"]):
            control += data - len(candidates[unit]["data"])
            data = len(candidates[unit]["data"])
        if control > len(candidates[unit]["control"]):
            data = min(data + control - len(candidates[unit]["control"]),
                       len(candidates[unit]["data"]))
            control = len(candidates[unit]["control"])
        plan[unit] = (control, data, have_control, have_data)

    # draw
    scans = {}
    new_rows = []
    # ids of rows that left the table stay in its comments and are never reused
    used = re.findall(r"\bM(\d+)\b", arguments.table.read_text()) if arguments.table.exists() else []
    next_id = 1 + max([int(number) for number in used] or [0])
    with tempfile.TemporaryDirectory() as folder:
        for unit in UNITS:
            if unit not in plan:
                continue
            for klass, count in (("control", plan[unit][0]), ("data", plan[unit][1])):
                key = f"{arguments.seed}:{unit}:{klass}"
                for pick in sorted(shuffle(candidates[unit][klass], count, key, folder)):
                    relative, number = pick.rsplit(":", 1)
                    if relative not in scans:
                        scans[relative] = scan_file(ROOT / relative)
                    line = scans[relative][int(number) - 1]
                    sites = operator_sites(line)
                    operator = shuffle([name for name in OPERATORS if name in sites], 1,
                                       f"{arguments.seed}:{pick}:operator", folder)[0]
                    labels = [str(index) for index in range(len(sites[operator]))]
                    site = int(shuffle(labels, 1, f"{arguments.seed}:{pick}:site", folder)[0])
                    new_text = apply_site(line.text, sites[operator][site]).strip()
                    list_path, test = UNITS[unit]
                    if not test and (ROOT / list_path).exists():
                        test = first_test(ROOT / list_path)
                    new_rows.append({
                        "id": f"M{next_id:02d}", "unit": unit, "file": relative,
                        "line": str(line.number), "class": klass, "operator": operator,
                        "old": line.text.strip(), "new": new_text, "test": test or "-",
                    })
                    next_id += 1

    for unit, (control, data, have_control, have_data) in plan.items():
        print(f"{unit:12} logic {logic[unit]:5}  share {shares[unit][0]}+{shares[unit][1]}"
              f"  held {have_control}+{have_data}  drawn {control}+{data}")
    if not new_rows:
        print("no rows drawn")
        return 0
    write_rows(arguments.table, existing, new_rows, arguments.seed, arguments.date,
               {unit: shares[unit] for unit in sorted(plan)
                if unit not in fixed and sum(shares[unit])})
    print(f"{len(new_rows)} rows added to {arguments.table}")
    return 0


def old_lines(relative, revision):
    """Stripped lines of a file at a revision, empty where it did not exist."""
    completed = subprocess.run(["git", "-C", str(ROOT), "show", f"{revision}:{relative}"],
                               stdout=subprocess.PIPE, stderr=subprocess.DEVNULL, text=True)
    if completed.returncode != 0:
        return set()
    return {text.strip() for text in completed.stdout.splitlines()}


def draw_new_lines(arguments):
    """Rows over the candidate lines that are new since a revision, across all units."""
    revision = subprocess.run(["git", "-C", str(ROOT), "rev-parse", "--short",
                               arguments.since], stdout=subprocess.PIPE, text=True, check=True)
    revision = revision.stdout.strip()
    existing = read_table(arguments.table)
    taken = {(row["file"], row["old"]) for row in existing}
    candidates = {"control": [], "data": []}
    owner = {}
    scans = {}
    for unit in UNITS:
        for path in unit_files(unit):
            relative = str(path.relative_to(ROOT))
            before = old_lines(relative, revision)
            scans[relative] = scan_file(path)
            for line in scans[relative]:
                text = line.text.strip()
                if not line.logic or text in before or (relative, text) in taken:
                    continue
                if "\t" not in line.text and candidate(line):
                    candidates[line.klass].append(f"{relative}:{line.number:05d}")
                    owner[relative] = unit
    control = min(arguments.rows - arguments.rows // 2, len(candidates["control"]))
    data = min(arguments.rows - control, len(candidates["data"]))
    print(f"new lines since {revision}: control {len(candidates['control'])}"
          f"  data {len(candidates['data'])}  drawn {control}+{data}")
    if arguments.list:
        for klass in candidates:
            for pick in candidates[klass]:
                print(klass, pick)
        return 0

    used = re.findall(r"\bM(\d+)\b", arguments.table.read_text()) if arguments.table.exists() else []
    next_id = 1 + max([int(number) for number in used] or [0])
    new_rows = []
    with tempfile.TemporaryDirectory() as folder:
        for klass, count in (("control", control), ("data", data)):
            key = f"{arguments.seed}:since:{revision}:{klass}"
            for pick in sorted(shuffle(candidates[klass], count, key, folder)):
                relative, number = pick.rsplit(":", 1)
                line = scans[relative][int(number) - 1]
                sites = operator_sites(line)
                operator = shuffle([name for name in OPERATORS if name in sites], 1,
                                   f"{arguments.seed}:{pick}:operator", folder)[0]
                labels = [str(index) for index in range(len(sites[operator]))]
                site = int(shuffle(labels, 1, f"{arguments.seed}:{pick}:site", folder)[0])
                unit = owner[relative]
                list_path, test = UNITS[unit]
                if not test and (ROOT / list_path).exists():
                    test = first_test(ROOT / list_path)
                new_rows.append({
                    "id": f"M{next_id:02d}", "unit": unit, "file": relative,
                    "line": str(line.number), "class": klass, "operator": operator,
                    "old": line.text.strip(),
                    "new": apply_site(line.text, sites[operator][site]).strip(),
                    "test": test or "-",
                })
                next_id += 1
    if not new_rows:
        print("no rows drawn")
        return 0
    text = arguments.table.read_text()
    text += (f"# draw seed {arguments.seed}, {arguments.date}, {len(new_rows)} rows over the"
             f" lines new since {revision}\n")
    for row in new_rows:
        text += "\t".join(row[column] for column in COLUMNS) + "\n"
    arguments.table.write_text(text)
    print(f"{len(new_rows)} rows added to {arguments.table}")
    return 0


def first_test(list_path):
    for text in list_path.read_text().splitlines():
        words = text.split("#", 1)[0].split()
        if words:
            return words[0]
    return ""


DRAW_LINE = re.compile(r"^# draw seed (\d+), (\S+), shares? ?(.*)$", re.MULTILINE)


def recorded_shares(path):
    """Control and data shares of every unit, as its first draw fixed them."""
    shares = {}
    if path.exists():
        for match in DRAW_LINE.finditer(path.read_text()):
            for unit, control, data in re.findall(r"(\w+) (\d+)\+(\d+)", match.group(3)):
                shares.setdefault(unit, (int(control), int(data)))
    return shares


def write_rows(path, existing, rows, seed, date, shares):
    if not path.exists() or not existing:
        head = [
            "# Deliberate test bugs. Every row is a fault that dv/mutants/run.py plants in a",
            "# copy of the RTL under build/mutants, never in the design itself.",
            "\t".join(COLUMNS),
        ]
        text = "\n".join(head) + "\n"
    else:
        text = path.read_text()
    listed = ", ".join(f"{unit} {control}+{data}" for unit, (control, data) in shares.items())
    text += f"# draw seed {seed}, {date}, shares {listed}\n".replace(", shares \n", "\n")
    for row in rows:
        text += "\t".join(row[column] for column in COLUMNS) + "\n"
    path.write_text(text)


if __name__ == "__main__":
    sys.exit(main())
