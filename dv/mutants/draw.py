#!/usr/bin/env python3
import argparse
import fnmatch
import glob
import hashlib
import os
import re
import shlex
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test", "joined"]

# unit and test target per file, first match wins
UNITS = [
    ("rtl/hf_tage*.v", "hf_tage", "test-tage"),
    ("rtl/hf_ghist*.v", "hf_ghist", "test-ghist"),
    ("rtl/hf_ftq.v", "hf_ftq", "test-ftq"),
    ("rtl/hf_ras.v", "hf_ras", "test-ras"),
    ("rtl/hf_ctl.v", "hf_ctl", "test-ctl"),
    ("rtl/hf_bpu*.v", "hf_bpu", "test-bpu"),
    ("rtl/hf_btb.v", "hf_btb", "test-btb"),
    ("rtl/hf_ubtb.v", "hf_ubtb", "test-ubtb"),
    ("rtl/hf_fetch*.v", "hf_fetch", "test-fetch"),
    ("rtl/hf_icache.v", "hf_icache", "test-icache"),
    ("rtl/hf_itlb.v", "hf_itlb", "test-itlb"),
    ("rtl/hf_pdec.v", "hf_pdec", "test-dec"),
    ("rtl/hf_uopc*.v", "hf_uopc", "test-dec"),
    ("rtl/hf_ifu.v", "hf_ifu", "test-top"),
]

OPERATORS = ["invert", "eq", "logic", "less", "const", "offset", "ternary", "stuck"]

DECL = re.compile(r"^(input|output|inout|wire|reg|logic|integer|genvar|parameter|localparam)\b")
SKIP = re.compile(
    r"^(module|endmodule|function|endfunction|task|endtask|generate|endgenerate|always\w*|initial"
    r"|endcase|for|while|repeat|forever|default\s*:\s*(begin)?\s*$|\$)"
)
BEGIN_END = re.compile(r"^(end\s*)?(else\s*)?(begin)?(\s*:\s*\w+)?$")
IF_HEAD = re.compile(r"^(end\s+)?(else\s+)?if\s*\(")
CASE_HEAD = re.compile(r"^(unique\s+|priority\s+)?case[zx]?\s*\(")
LABEL_ONLY = re.compile(r"^[\w'`{},\s]+:\s*(begin)?(\s*:\s*\w+)?$")
LABEL = re.compile(r"^([\w'`{},\s]+|default)\s*:\s*(?=\S)")
INSTANCE = re.compile(r"^([a-zA-Z_]\w*)(\s*#\s*\(|\s+[a-zA-Z_]\w*\s*\()")
ASSIGN = re.compile(
    r"^(assign\s+|(?:wire|reg|logic)\s+(?:signed\s+)?(?:\[[^\]]*\]\s*)?)?"
    r"([a-zA-Z_]\w*(?:\s*\[[^\]]*\])*|\{[^}]*\})\s*(<=|=)(?!=)\s*"
)
CONTROL_WORDS = {"state", "st", "fsm", "valid", "vld", "v", "ready", "rdy", "en", "enable", "we",
                 "wen", "re", "ren", "ptr", "head", "tail"}


def code_of(text):
    return text.split("//", 1)[0].rstrip()


def match_paren(code, start):
    depth = 0
    for pos in range(start, len(code)):
        if code[pos] == "(":
            depth += 1
        elif code[pos] == ")":
            depth -= 1
            if depth == 0:
                return pos
    return -1


def net_depth(code):
    return sum(code.count(c) for c in "([{") - sum(code.count(c) for c in ")]}")


def is_control_name(lhs):
    name = re.match(r"\{?\s*([a-zA-Z_]\w*)", lhs)
    words = re.split(r"[_\d]+", name.group(1).lower()) if name else []
    return any(word in CONTROL_WORDS for word in words)


def declarations(lines):
    decls = {}
    for text in lines:
        code = code_of(text).strip()
        head = re.match(r"^(input|output|inout|wire|reg|logic)\b(\s+(wire|reg|logic)\b)?"
                        r"(\s+signed\b)?\s*(\[[^\]]*\])?\s*(.*)$", code)
        if not head:
            continue
        packed = head.group(5) is not None
        for item in head.group(6).rstrip(";,").split(","):
            item = item.split("=", 1)[0].strip()
            name = re.match(r"^([a-zA-Z_]\w*)\s*(\[)?", item)
            if name:
                decls[name.group(1)] = (packed, name.group(2) is not None)
    return decls


def one_bit(lhs, decls):
    plain = re.fullmatch(r"([a-zA-Z_]\w*)", lhs)
    if plain:
        return decls.get(plain.group(1)) == (False, False)
    single = re.fullmatch(r"([a-zA-Z_]\w*)\s*\[[^\]:]*\]", lhs)
    if single:
        return decls.get(single.group(1)) in ((True, False), (False, True))
    return False


def scan(path):
    with open(path) as handle:
        lines = handle.read().split("\n")
    found = {}
    ifdef_depth = 0
    in_header = False
    in_instance = False
    pending = None
    for number, text in enumerate(lines, 1):
        code = code_of(text).strip()
        if code.startswith("`"):
            if re.match(r"`(ifdef|ifndef)\b", code):
                ifdef_depth += 1
            elif code.startswith("`endif"):
                ifdef_depth -= 1
            continue
        if not code:
            continue
        if in_header:
            in_header = not code.endswith(");")
            continue
        if code.startswith("module"):
            in_header = not code.endswith(");")
            continue
        if in_instance:
            in_instance = not code.endswith(");")
            continue
        head = INSTANCE.match(code)
        if head and head.group(1) not in ("if", "case", "casez", "casex", "assign", "for", "while",
                                          "else", "end", "begin", "always", "wire", "reg", "return"):
            in_instance = not code.endswith(");")
            pending = None
            continue

        if pending:
            kind, cls, lhs = "cont", pending[0], None
            region = (0, len(code))
        elif IF_HEAD.match(code) or CASE_HEAD.match(code):
            kind, cls, lhs = ("if" if IF_HEAD.match(code) else "case"), "control", None
            open_at = code.index("(")
            close_at = match_paren(code, open_at)
            region = (open_at + 1, close_at if close_at > 0 else len(code))
        else:
            body = code
            offset = 0
            label = LABEL.match(code)
            if label and "?" not in code.split(":")[0]:
                offset = label.end()
                body = code[offset:]
            assign = ASSIGN.match(body)
            if SKIP.match(code) or BEGIN_END.match(code) or LABEL_ONLY.match(code) or \
               code.startswith((".", ")", "#")) or "\t" in text:
                pending = None
                continue
            if DECL.match(body) and not (assign and assign.group(1)):
                continue
            if not assign:
                continue
            kind, lhs = "assign", assign.group(2).strip()
            cls = "control" if is_control_name(lhs) else "data"
            region = (offset + assign.end(), len(code))

        # a statement spans lines until its parentheses close and, for an assignment, its semicolon
        depth = (pending[1] if pending else 0) + net_depth(code)
        open_assign = (pending[2] if pending else kind == "assign") and not code.endswith(";")
        pending = (cls, depth, pending[2] if pending else kind == "assign") \
            if depth > 0 or open_assign else None
        if ifdef_depth == 0 and "\t" not in text:
            found[number] = (cls, kind, region, lhs)
    return lines, found


def mutate(op, code, kind, region, lhs, decls):
    start, end = region
    part = code[start:end]

    def put(new_part):
        return code[:start] + new_part + code[end:]

    if op == "invert":
        if kind == "if" and end < len(code):
            single = re.fullmatch(r"\s*!\s*([a-zA-Z_][\w.]*(\[[^\]]*\])?|\(.*\))\s*", part)
            if single and (not single.group(1).startswith("(") or
                           match_paren(single.group(1), 0) == len(single.group(1)) - 1):
                return put(single.group(1))
            return put("!(" + part.strip() + ")")
        bang = re.search(r"!(?!=)\s*(?=[a-zA-Z_(])", part)
        return put(part[:bang.start()] + part[bang.end():]) if bang else None
    if op == "eq":
        hit = re.search(r"(?<![=!<>])(==|!=)(?!=)", part)
        if hit:
            swap = "!=" if hit.group(1) == "==" else "=="
            return put(part[:hit.start()] + swap + part[hit.end():])
        return None
    if op == "logic":
        hit = re.search(r"&&|\|\|", part)
        if hit:
            swap = "||" if hit.group(0) == "&&" else "&&"
            return put(part[:hit.start()] + swap + part[hit.end():])
        return None
    if op == "less":
        hit = re.search(r"(?<![<])<(=?)(?![<=])", part)
        if hit:
            swap = "<" if hit.group(1) else "<="
            return put(part[:hit.start()] + swap + part[hit.end():])
        return None
    if op == "const":
        hit = re.search(r"(?<![\w'])1'b([01])(?!\w)", part)
        if hit:
            flip = "1'b0" if hit.group(1) == "1" else "1'b1"
            return put(part[:hit.start()] + flip + part[hit.end():])
        return None
    if op == "offset":
        for hit in re.finditer(r"([+-])(\s*)(?:(\d+)'[dDhHbB])?0*1(?![\w'.])", part):
            before = part[:hit.start()]
            if before.count("[") > before.count("]") or before.rstrip().endswith(("+", "-")):
                continue
            width = int(hit.group(3)) if hit.group(3) else 0
            value = "2" if width == 0 else "%d'd2" % max(width, 2)
            return put(before + hit.group(1) + hit.group(2) + value + part[hit.end():])
        return None
    if op == "ternary":
        quest = part.find("?")
        if quest < 0:
            return None
        depth, nested, colon, stop = 0, 0, -1, len(part)
        for pos in range(quest + 1, len(part)):
            char = part[pos]
            if char in "([{":
                depth += 1
            elif char in ")]}":
                depth -= 1
                if depth < 0:
                    stop = pos
                    break
            elif depth == 0 and char == "?":
                nested += 1
            elif depth == 0 and char == ":" and colon < 0:
                if nested:
                    nested -= 1
                else:
                    colon = pos
            elif depth == 0 and char in ";," and colon >= 0:
                stop = pos
                break
        if colon < 0 or (stop == len(part) and not code.endswith(";") and end == len(code)):
            return None
        first, second = part[quest + 1:colon].strip(), part[colon + 1:stop].strip()
        if not first or not second or first == second:
            return None
        return put(part[:quest + 1] + " " + second + " : " + first + part[stop:])
    if op == "stuck":
        if kind != "assign" or not code.endswith(";") or not one_bit(lhs, decls):
            return None
        rhs = code[start:len(code) - 1].strip()
        if rhs in ("1'b0", "0"):
            return None
        return code[:start] + "1'b0;"
    return None


def lint_messages(path, text, module, extra):
    with tempfile.TemporaryDirectory() as work:
        copy = os.path.join(work, os.path.basename(path))
        with open(copy, "w") as handle:
            handle.write(text)
        run = subprocess.run(
            ["verilator", "--lint-only", "-Wno-fatal", "-I" + os.path.join(ROOT, "rtl/include"),
             "-y", os.path.join(ROOT, "rtl"), "-y", os.path.join(ROOT, "rtl/ram"),
             "--top-module", module] + extra + [copy],
            capture_output=True, text=True, cwd=work)
    messages = set()
    for line in (run.stdout + run.stderr).splitlines():
        if line.startswith("%"):
            messages.add(re.sub(r"\S+:\d+:\d+:\s*", "", line))
    return run.returncode, messages


def random_source(seed, work):
    path = os.path.join(work, "random.bin")
    with open(path, "wb") as handle:
        for block in range(1 << 15):
            handle.write(hashlib.sha256(("%s:%d" % (seed, block)).encode()).digest())
    return path


def shuf(args, source, lines=None):
    run = subprocess.run(["shuf", "--random-source=" + source] + args, input=lines,
                         capture_output=True, text=True, check=True)
    return run.stdout.split("\n")[:-1]


def read_table(path):
    rows, comments = [], []
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle.read().split("\n"):
                if line.startswith("#"):
                    comments.append(line)
                elif line and not line.startswith("id\t"):
                    rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows, comments


def main():
    parser = argparse.ArgumentParser(description="draw mutant rows and append them to a table")
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--seed", required=True)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--files", nargs="+", default=["rtl/hf_*.v"])
    parser.add_argument("--target", help="test target for every row instead of the unit's own")
    parser.add_argument("--lint-flags", default="", help="extra verilator arguments for the lint")
    parser.add_argument("--joined", default="", help="comma-separated units whose rows join CI")
    args = parser.parse_args()
    os.chdir(ROOT)

    files = sorted(set(f for pattern in args.files for f in glob.glob(pattern)))
    if not files:
        sys.exit("draw: no files match " + " ".join(args.files))
    rows, comments = read_table(args.table)
    taken = {(row["file"], row["old"]) for row in rows}
    joined = set(filter(None, args.joined.split(",")))

    scans, candidates = {}, []
    for path in files:
        scans[path] = scan(path)
        candidates += ["%s:%d" % (path, number) for number in sorted(scans[path][1])]
    quota = {"control": (args.count + 1) // 2, "data": args.count // 2}

    with tempfile.TemporaryDirectory() as work:
        source = random_source(args.seed, work)
        order = shuf([], source, "\n".join(candidates) + "\n")
        offsets = shuf(["-r", "-n", str(len(order)), "-i", "0-%d" % (len(OPERATORS) - 1)], source)

    extra = [os.path.join(ROOT, word) if os.path.exists(word) else word
             for word in args.lint_flags.split()]
    baseline, decls, drawn = {}, {}, []
    for entry, offset in zip(order, offsets):
        if not any(quota.values()):
            break
        path, number = entry.rsplit(":", 1)
        number = int(number)
        lines, found = scans[path]
        cls, kind, region, lhs = found[number]
        old = lines[number - 1]
        if quota[cls] == 0 or (path, old.strip()) in taken:
            continue
        module = re.search(r"^\s*module\s+(\w+)", "\n".join(lines), re.M).group(1)
        if path not in baseline:
            baseline[path] = lint_messages(path, "\n".join(lines), module, extra)
            if baseline[path][0] != 0:
                sys.exit("draw: %s does not lint as it stands:\n%s"
                         % (path, "\n".join(sorted(baseline[path][1]))))
            decls[path] = declarations(lines)
        code = code_of(old)
        for step in range(len(OPERATORS)):
            op = OPERATORS[(int(offset) + step) % len(OPERATORS)]
            new_code = mutate(op, code, kind, region, lhs, decls[path])
            if new_code is None or new_code.strip() == code.strip():
                continue
            new = new_code + old[len(code):]
            mutant = lines[:number - 1] + [new] + lines[number:]
            status, messages = lint_messages(path, "\n".join(mutant), module, extra)
            if status != 0 or messages - baseline[path][1]:
                continue
            unit = target = None
            for pattern, unit_name, unit_target in UNITS:
                if fnmatch.fnmatch(path, pattern):
                    unit, target = unit_name, unit_target
                    break
            unit = unit or os.path.basename(path)[:-2]
            target = args.target or target
            if not target:
                sys.exit("draw: no test target for " + path)
            drawn.append({"unit": unit, "file": path, "line": str(number), "class": cls,
                          "old": old.strip(), "new": new.strip(), "test": target,
                          "joined": "yes" if unit in joined else "no"})
            taken.add((path, old.strip()))
            quota[cls] -= 1
            break

    if any(quota.values()) or not drawn:
        sys.exit("draw: candidates ran out, still missing %s" % quota)
    first = len(rows) + 1
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    for index, row in enumerate(sorted(drawn, key=lambda r: (r["file"], int(r["line"])))):
        row["id"] = "m%02d" % (next_id + index)
        rows.append(row)
    if not comments:
        comments = ["# Deliberate test bugs. Each row is a one-line RTL fault that dv/mutants/run.sh",
                    "# applies to a copy of the tree under build/mutants/, never to rtl/ itself."]
    comments.append("# rows %s to %s generated by: dv/mutants/draw.py %s"
                    % (rows[first - 1]["id"], rows[-1]["id"], shlex.join(sys.argv[1:])))
    os.makedirs(os.path.dirname(os.path.abspath(args.table)), exist_ok=True)
    with open(args.table, "w") as handle:
        handle.write("\n".join(comments) + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
    for row in rows[first - 1:]:
        print("%s %-9s %s:%s %s\n    - %s\n    + %s" % (row["id"], row["unit"], row["file"],
                                                       row["line"], row["class"], row["old"],
                                                       row["new"]))


if __name__ == "__main__":
    main()
