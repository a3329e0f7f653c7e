#!/usr/bin/env python3
import glob
import os
import re
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"
DROPPED = "dv/mutants/dropped.tsv"
ROWS = 30
PER_CLASS = ROWS // 2
UNIT_CAP = 5

UNITS = ["lane", "bond", "txfrm", "qos", "rxchk", "retry", "vcbuf", "mgmt"]
UNIT_TEST = {
    "lane": "test-lane",
    "bond": "test-bond",
    "txfrm": "test-txfrm",
    "qos": "test-qos",
    "rxchk": "test-rxchk",
    "retry": "test-retry",
    "vcbuf": "test-vcbuf",
    "mgmt": "test-mgmt",
}

COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "result", "reason"]
HEADER = """\
# Deliberate test bugs. Each row is one fault that dv/mutants/run.py applies to a
# copy of the RTL tree under build/mutants; the files in rtl/ are never edited.
# Rows come from dv/mutants/draw.py. A row leaves only if its mutant does not
# build or its line is gone, and later draws only append rows.
"""

SHUF_SOURCE = "openssl enc -aes-256-ctr -pass pass:ysl -nosalt </dev/zero 2>/dev/null"

TOKEN = re.compile(r"""
    (?P<space>\s+)
  | (?P<number>\d*'[sS]?[bBoOdDhH][0-9a-fA-F_xXzZ?]+|\d+)
  | (?P<macro>`\w+)
  | (?P<name>[A-Za-z_][\w$]*)
  | (?P<op><<<|>>>|===|!==|<<|>>|<=|>=|==|!=|&&|\|\||~&|~\||~\^|\^~|\+:|-:|\*\*|[-+*/%<>=!~&|^?:;,.()\[\]{}@#])
""", re.X)

SKIP_FIRST = {"for", "localparam", "parameter", "input", "output", "inout", "integer", "genvar",
              "module", "endmodule", "function", "endfunction", "always", "begin", "end", "case",
              "casez", "endcase", "generate", "endgenerate", "initial", "default"}

CONTROL_NAME = re.compile(
    r"state|count|cnt|ptr|valid|ready|(^|_)en($|_)|enable|req|ack|take|grant|busy|full|empty|"
    r"done|start|timer|settle|pending|recover|lock|sel|mode|stall|wait|snc|seq|left|credit|"
    r"active|slot|load|clear|flush|expire|found|win")

OPERAND_END = {"name", "number", "macro"}
CONTINUATION = {"||", "&&", "|", "&", "^", "+", "-", "*", "?", ":", "==", "!=", "<", ">", ">="}


def tokenize(code):
    tokens = []
    position = 0
    while position < len(code):
        match = TOKEN.match(code, position)
        if not match:
            return None
        if match.lastgroup != "space":
            tokens.append((match.lastgroup, match.group(), match.start(), match.end()))
        position = match.end()
    return tokens


def depth_list(tokens):
    depth = 0
    depths = []
    for kind, text, _, _ in tokens:
        if text in ")]}":
            depth -= 1
        depths.append(depth)
        if text in "([{":
            depth += 1
    return depths


def widths_of(lines):
    widths = {}
    declaration = re.compile(
        r"^\s*(input|output|inout)?\s*(wire|reg|logic)?\s*(signed\s*)?(\[[^\]]*\])?\s*([A-Za-z_]\w*)")
    for line in lines:
        code = line.split("//")[0]
        match = declaration.match(code)
        if match and (match.group(1) or match.group(2)):
            widths[match.group(5)] = 1 if match.group(4) is None else 2
    return widths


def analyse(tokens):
    # kind of line, assigned name and the token ranges that hold expressions
    depths = depth_list(tokens)
    start = 0
    while start < len(tokens) and tokens[start][1] in ("end", "else"):
        start += 1
    if start == len(tokens):
        return None
    first = tokens[start][1]
    if first == "if":
        close = start + 1
        while close < len(tokens) and not (tokens[close][1] == ")" and depths[close] == depths[start + 1]):
            close += 1
        if close >= len(tokens):
            return None
        regions = [(start + 2, close)]
        for index in range(close + 1, len(tokens)):
            if tokens[index][1] in ("<=", "=") and depths[index] == depths[start]:
                regions.append((index + 1, len(tokens)))
                break
        return "condition", None, regions
    if first in SKIP_FIRST or first in ("wire", "reg", "assign") and "=" not in [t[1] for t in tokens]:
        return None
    if first == "." or first.startswith("`"):
        return None
    if first in CONTINUATION:
        return "continuation", None, [(start, len(tokens))]
    if tokens[start][0] == "op" and first not in ("(", "{", "!", "~"):
        return None
    for index in range(start, len(tokens)):
        text = tokens[index][1]
        if depths[index] != depths[start]:
            continue
        if text in ("<=", "="):
            colon = [i for i in range(start, index) if tokens[i][1] == ":" and depths[i] == depths[start]]
            head = colon[-1] + 1 if colon else start
            lhs = [tokens[i] for i in range(head, index) if tokens[i][0] == "name" and depths[i] == depths[start]
                   and tokens[i][1] not in ("assign", "wire", "reg", "signed")]
            if not lhs:
                return None
            return "assignment", lhs[0][1], [(index + 1, len(tokens))]
        if text == ":" and "?" not in [t[1] for t in tokens[start:index]]:
            if index + 1 < len(tokens) and tokens[index + 1][1] == "begin":
                labels = [t for t in tokens[start:index] if t[0] == "number"]
                return ("case label", None, [(start, index)]) if labels else None
    return None


def sites(tokens, kind, regions, target):
    # first site of every operator that applies to the line
    found = {}
    depths = depth_list(tokens)

    def add(name, value):
        if name not in found:
            found[name] = value

    for low, high in regions:
        for index in range(low, high):
            kind, text, _, _ = tokens[index]
            before = tokens[index - 1] if index > 0 else ("op", "", 0, 0)
            binary = before[0] in OPERAND_END or before[1] in (")", "]", "}")
            inside = sum(1 for t in tokens[:index] if t[1] == "[") > sum(1 for t in tokens[:index] if t[1] == "]")
            if text == "==":
                add("eq_to_ne", (index, "!="))
            elif text == "!=":
                add("ne_to_eq", (index, "=="))
            elif text == "<" and not inside:
                add("lt_to_le", (index, "<="))
            elif text == "<=" and not inside:
                add("le_to_lt", (index, "<"))
            elif text == ">" and not inside:
                add("gt_to_ge", (index, ">="))
            elif text == ">=" and not inside:
                add("ge_to_gt", (index, ">"))
            elif text == "&&":
                add("and_to_or", (index, "||"))
            elif text == "||":
                add("or_to_and", (index, "&&"))
            elif text == "|" and binary:
                add("bitor_to_bitand", (index, "&"))
            elif text == "&" and binary:
                add("bitand_to_bitor", (index, "|"))
            elif text == "+" and binary and not inside:
                add("add_to_sub", (index, "-"))
            elif text == "-" and binary and not inside:
                add("sub_to_add", (index, "+"))
            elif kind == "number" and "'" in text and not inside:
                constant = re.fullmatch(r"(\d+)'([bdh])([0-9a-fA-F_]+)", text)
                if constant:
                    width = int(constant.group(1))
                    base = {"b": 2, "d": 10, "h": 16}[constant.group(2)]
                    value = int(constant.group(3).replace("_", ""), base)
                    layout = {2: "{:b}", 10: "{:d}", 16: "{:x}"}[base]
                    up = (value + 1) % (1 << width)
                    add("const_plus_one", (index, f"{width}'{constant.group(2)}" + layout.format(up)))
                    if value > 0:
                        add("const_minus_one", (index, f"{width}'{constant.group(2)}" + layout.format(value - 1)))
            elif kind == "number" and before[1] == "[" and index + 1 < len(tokens) and tokens[index + 1][1] == "]":
                previous = tokens[index - 2] if index > 1 else ("op", "", 0, 0)
                if previous[0] == "name" or previous[1] == "]":
                    value = int(text)
                    add("index_off_by_one", (index, str(value + 1 if value == 0 else value - 1)))
            if text in ("|", "||") and (text == "||" or binary):
                term = index + 1
                while term < high and tokens[term][1] in ("!", "~"):
                    term += 1
                if term < high and tokens[term][1] == "(":
                    level = depths[term]
                    term += 1
                    while term < high and not (tokens[term][1] == ")" and depths[term] == level):
                        term += 1
                    term += 1
                elif term < high and tokens[term][0] == "name":
                    term += 1
                    while term < high and tokens[term][1] == "[":
                        level = depths[term]
                        while term < high and not (tokens[term][1] == "]" and depths[term] == level):
                            term += 1
                        term += 1
                else:
                    term = None
                if term is not None and term <= high and (term == len(tokens) or tokens[term][1] in (
                        "|", "||", "&&", ")", ";", ",", "}", "?")):
                    add("drop_or_term", ("drop", index, term))
            if text == "?" and "swap_ternary" not in found:
                level = depths[index]
                nested = 0
                colon = None
                for scan in range(index + 1, high):
                    if depths[scan] != level:
                        continue
                    if tokens[scan][1] == "?":
                        nested += 1
                    elif tokens[scan][1] == ":":
                        if nested == 0:
                            colon = scan
                            break
                        nested -= 1
                if colon is not None:
                    end = colon + 1
                    while end < len(tokens) and not (depths[end] < level or (
                            depths[end] == level and tokens[end][1] in (";", ","))):
                        end += 1
                    if end < len(tokens):
                        add("swap_ternary", ("swap", index, colon, end))
    if kind == "condition":
        add("invert_condition", ("invert", regions[0][0], regions[0][1]))
    if target and re.search(r"(^|_)en$|enable$", target) and tokens[-1][1] == ";":
        low = regions[0][0]
        add("stuck_enable", ("stuck", low, len(tokens) - 1))
    return found


OPERATORS = ["eq_to_ne", "ne_to_eq", "lt_to_le", "le_to_lt", "gt_to_ge", "ge_to_gt", "and_to_or",
             "or_to_and", "bitor_to_bitand", "bitand_to_bitor", "add_to_sub", "sub_to_add",
             "const_plus_one", "const_minus_one", "index_off_by_one", "invert_condition",
             "swap_ternary", "drop_or_term", "stuck_enable"]


def rewrite(code, tokens, site):
    def span(low, high):
        return code[tokens[low][2]:tokens[high - 1][3]]

    if site[0] == "drop":
        _, low, high = site
        return code[:tokens[low - 1][3]] + code[tokens[high - 1][3]:]
    if site[0] == "swap":
        _, question, colon, end = site
        left = span(question + 1, colon)
        right = span(colon + 1, end)
        return code[:tokens[question + 1][2]] + right + " : " + left + code[tokens[end - 1][3]:]
    if site[0] == "invert":
        _, low, high = site
        return code[:tokens[low][2]] + "!(" + span(low, high) + ")" + code[tokens[high - 1][3]:]
    if site[0] == "stuck":
        _, low, high = site
        return code[:tokens[low][2]] + "1'b1" + code[tokens[high - 1][3]:]
    index, text = site
    return code[:tokens[index][2]] + text + code[tokens[index][3]:]


def unit_of(path):
    name = os.path.basename(path)[4:-2]
    return name.split("_")[0]


def candidates():
    found = []
    for path in sorted(glob.glob("rtl/ysl_*.v")):
        if path == "rtl/ysl_top.v":
            continue
        with open(path) as handle:
            lines = handle.read().split("\n")
        widths = widths_of(lines)
        pending = None  # class of an assignment that runs on to the next line
        for number, line in enumerate(lines, 1):
            code = line.split("//")[0].rstrip()
            tokens = tokenize(code)
            if not tokens:
                continue
            if pending:
                shape = ("continuation", None, [(0, len(tokens))])
            else:
                shape = analyse(tokens)
            if not shape:
                continue
            kind, target, regions = shape
            if kind in ("condition", "case label"):
                group = "control"
            elif kind == "assignment" and (CONTROL_NAME.search(target) or widths.get(target) == 1):
                group = "control"
            elif kind == "continuation":
                group = pending or "datapath"
            else:
                group = "datapath"
            if kind in ("assignment", "continuation"):
                pending = None if tokens[-1][1] == ";" else group
            # a right side without a signal is a reset value, default or tie-off and holds no logic
            if kind != "condition" and not any(token[0] == "name" and not token[1].isupper()
                                               for low, high in regions for token in tokens[low:high]):
                continue
            applicable = sites(tokens, kind, regions, target)
            if applicable:
                found.append((path, number, group, code, tokens, applicable))
    return found


def mutate(path, number, code, tokens, applicable):
    names = [name for name in OPERATORS if name in applicable]
    operator = names[number % len(names)]
    return operator, code.strip(), rewrite(code, tokens, applicable[operator]).strip()


def read_rows(path):
    rows = []
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                if line.startswith("#") or not line.strip():
                    continue
                fields = line.rstrip("\n").split("\t")
                if fields[0] == "id":
                    continue
                rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return rows


def main():
    pool = candidates()
    keyed = {f"{path}:{number}": entry for entry in pool for path, number in [entry[:2]]}
    listing = "".join(f"{key}\n" for key in keyed)
    order = subprocess.run(["bash", "-c", f"shuf --random-source=<({SHUF_SOURCE})"], input=listing,
                           capture_output=True, text=True, check=True).stdout.split()
    if sorted(order) != sorted(keyed):
        sys.exit("shuf returned a different set of lines")

    rows = read_rows(TABLE)
    used = {f"{row['file']}:{row['line']}" for row in rows + read_rows(DROPPED)}
    counts = {"control": 0, "datapath": 0}
    per_unit = {unit: 0 for unit in UNITS}
    for row in rows:
        counts[row["class"]] += 1
        per_unit[row["unit"]] += 1
    chosen = []

    def take(key):
        path, number, group, code, tokens, applicable = keyed[key]
        used.add(key)
        counts[group] += 1
        per_unit[unit_of(path)] += 1
        chosen.append(key)

    # first one control and one datapath line per unit, then any class up to two per unit
    for group in ("control", "datapath"):
        for unit in UNITS:
            if any(keyed[key][2] == group and unit_of(keyed[key][0]) == unit for key in chosen) or any(
                    row["unit"] == unit and row["class"] == group for row in rows):
                continue
            for key in order:
                if key not in used and keyed[key][2] == group and unit_of(keyed[key][0]) == unit:
                    take(key)
                    break
    for unit in UNITS:
        for key in order:
            if per_unit[unit] >= 2:
                break
            if key not in used and unit_of(keyed[key][0]) == unit and counts[keyed[key][2]] < PER_CLASS:
                take(key)

    # then the shuffled order, with equal classes and at most UNIT_CAP lines per unit
    for key in order:
        if len(rows) + len(chosen) >= ROWS:
            break
        path, number, group = keyed[key][:3]
        if key not in used and counts[group] < PER_CLASS and per_unit[unit_of(path)] < UNIT_CAP:
            take(key)

    next_id = max([int(row["id"][1:]) for row in rows + read_rows(DROPPED)] + [0]) + 1
    for key in sorted(chosen, key=lambda k: (UNITS.index(unit_of(keyed[k][0])), keyed[k][0], keyed[k][1])):
        path, number, group, code, tokens, applicable = keyed[key]
        operator, old, new = mutate(path, number, code, tokens, applicable)
        unit = unit_of(path)
        rows.append({"id": f"M{next_id:02d}", "unit": unit, "file": path, "line": str(number),
                     "class": group, "operator": operator, "old": old, "new": new,
                     "test": UNIT_TEST[unit], "result": "", "reason": ""})
        next_id += 1

    with open(TABLE, "w") as handle:
        handle.write(HEADER)
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
    print(f"{len(pool)} candidate lines, {len(chosen)} rows added, {len(rows)} in the table")


if __name__ == "__main__":
    main()
