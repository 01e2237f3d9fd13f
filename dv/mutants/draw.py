#!/usr/bin/env python3
import argparse
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
SEED = "raipur-attn mutants"
COLUMNS = ["id", "unit", "class", "file", "line", "old", "new", "test", "status"]
BANNER = ("# Deliberate test bugs. Each row is applied by run.py to its own copy of the tree, "
          "never to the product.")

# Units and their tests. The arith primitives are counted with the softmax but
# keep their own testbench. The FIFO, the RAM wrapper and the top level belong
# to no unit and have no unit test, so they are not drawn.
UNITS = {
    "frontend": ("frontend", "unit-frontend"),
    "walker": ("walker", "unit-walker"),
    "reader": ("reader", "unit-reader"),
    "score": ("score", "unit-score"),
    "softmax": ("softmax", "unit-softmax"),
    "arith": ("softmax", "unit-arith"),
    "value": ("value", "unit-value"),
    "writeback": ("writeback", "unit-writeback"),
}
GENERATED = {"rtl/softmax/rpa_exp2_table.sv"}

# OPERATORS
# Fixed order. A line takes the first operator that applies and the first
# place on the line where it applies.
ONE = re.compile(r"(\d*'[bBdDhH]0*)?1$")
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    ("<", "<="),
    ("<=", "<"),
    (">", ">="),
    (">=", ">"),
    ("+", "-"),
    ("-", "+"),
    ("<<", ">>"),
    (">>", "<<"),
    ("!", ""),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("'0", "'1"),
]

# CONTROL RULE
# A line is control when the changed token sits in any of these places:
#   - the reset branch of an always_ff
#   - an if, case or while condition, or the select of a ?: operator
#   - a statement that drives a control signal
# A control signal is one whose name ends in one of the words below (after
# pipeline suffixes such as _q2 are stripped, and AXI or APB names ending in
# valid or ready count too), a register that steps itself by one (a counter
# or pointer), or a single bit that is no number attribute (sign, NaN or
# rounding bits). Plain head and tail are queue pointers, while pair_head is
# an attention head. An instance connection is judged by the port name of the
# instantiated module. Every other line is datapath.
CONTROL_WORDS = set("""
    valid ready count counter credit credits ptr state flag flags busy full empty done take
    taken issue issued pop push live kill killed abort aborted aborting fire start started stall
    hold held enable en we re ren pending ack req irq error err idle active room ok last first
    tag id slot mark marker load fetch doorbell go offer skip finish retire
    dispatched left backlog waiting handshake drained free alloc release open opens close
    closes cancel complete sent occupied occupancy fill filled flush hazard conflict seen drop
    dropping discard refused fail failed failure clear reserved needed arrived phase
""".split())

DATA_WORDS = set("""
    sign nan inf infinite zero guard sticky up negative present carry poison overflow special
""".split())
SINGLE_BIT = re.compile(r"\blogic\s+(\[[^]]*\]\s*)?([A-Za-z_]\w*(?:\s*,\s*[A-Za-z_]\w*)*)\s*[;,)]")

DECLARATIONS = set("""
    localparam parameter typedef logic bit wire reg int integer genvar import export input
    output inout var automatic static string byte shortint longint real enum struct union
""".split())
OPEN = {"(", "[", "{", "'("}
CLOSE = {")", "]", "}"}
SELECT_ENDS = {",", "?", ":", "return", "assign"}
BLOCK_WORDS = {"begin", "end", "else", "endcase", "endmodule", "endpackage", "endfunction",
               "generate", "endgenerate"}

TOKEN = re.compile(r"""
    (?P<num>\d*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|'[01xXzZ]|\d[\d_]*)
  | (?P<id>[A-Za-z_$][\w$]*)
  | (?P<str>"(?:\\.|[^"\\])*")
  | (?P<op><<<|>>>|===|!==|->|=>|<<|>>|<=|>=|==|!=|&&|\|\||\+:|-:|::|\+\+|--|'\(|\S)
""", re.X)


def rtl_files(list_file):
    files = []
    for entry in list_file.read_text().split():
        if entry == "-F":
            continue
        path = list_file.parent / entry
        files += rtl_files(path) if entry.endswith(".f") else [path]
    return files


def owning_unit(rel):
    parts = rel.split("/")
    if rel in GENERATED or rel.endswith("_chk.sv") or parts[1] not in UNITS:
        return None
    return UNITS[parts[1]]


def blank_comments(text):
    out = list(text)
    i = 0
    while i < len(text):
        if text.startswith("//", i) or text.startswith("`", i):
            end = text.find("\n", i)
            end = len(text) if end < 0 else end
        elif text.startswith("/*", i):
            end = text.find("*/", i) + 2
        elif text[i] == '"':
            end = text.index('"', i + 1) + 1
            i = end
            continue
        else:
            i += 1
            continue
        for k in range(i, end):
            if out[k] != "\n":
                out[k] = " "
        i = end
    return "".join(out)


def tokenize(text):
    starts = [0] + [m.end() for m in re.finditer("\n", text)]
    tokens = []
    line = 0
    for m in TOKEN.finditer(text):
        while line + 1 < len(starts) and starts[line + 1] <= m.start():
            line += 1
        tokens.append({"text": m.group(), "kind": m.lastgroup, "line": line + 1,
                       "col": m.start() - starts[line], "skip": True, "cond": False,
                       "reset": False, "target": (), "assign": False, "bracket": False})
    return tokens


def group_end(tokens, i):
    depth = 0
    for k in range(i, len(tokens)):
        depth += tokens[k]["text"] in OPEN
        depth -= tokens[k]["text"] in CLOSE
        if depth == 0:
            return k
    return len(tokens) - 1


def classify_statement(tokens, stmt, reset, function):
    first = [tokens[k]["text"] for k in stmt[:3]]
    if not stmt or first[0] in DECLARATIONS:
        return
    instance = len(first) > 1 and tokens[stmt[1]]["kind"] in ("id", "op") and first[1] == "#"
    instance |= len(first) == 3 and tokens[stmt[0]]["kind"] == tokens[stmt[1]]["kind"] == "id" \
        and first[2] == "("
    depth = 0
    brackets = []
    lvalue_end = None
    connections = False
    port = None
    for n, k in enumerate(stmt):
        token = tokens[k]
        text = token["text"]
        if depth == 0 and lvalue_end is None and text in ("=", "<=") and not instance:
            lvalue_end = n
            token["assign"] = True
        if instance and depth == 0 and text == "(" and tokens[stmt[n - 1]]["kind"] == "id":
            connections = True
        if instance and connections and depth == 1 and text == "(":
            port = tokens[stmt[n - 1]]["text"]
        if text in OPEN:
            brackets.append(text)
            depth += 1
        elif text in CLOSE:
            brackets.pop()
            depth -= 1
        if depth < 2:
            port = None
        token["bracket"] = "[" in brackets
        token["target"] = (port,) if instance else ()
        token["module"] = first[0] if instance else None
        token["skip"] = instance and port is None
        token["reset"] = reset
    # A statement that starts with a type name and assigns nothing declares.
    if not instance and lvalue_end is None and len(stmt) > 1 and depth == 0:
        if tokens[stmt[0]]["kind"] == "id" and first[0] not in ("return", "assign") \
                and not any(tokens[k]["text"] in ("(", "++", "--") for k in stmt[1:2]):
            for k in stmt:
                tokens[k]["skip"] = True
            return
    if not instance:
        if first[0] == "return":
            target = (function,)
        else:
            lhs = stmt[:lvalue_end] if lvalue_end is not None else stmt[:1]
            target = tuple(tokens[k]["text"] + ("[]" if tokens[k + 1]["text"] == "[" else "")
                           for k in lhs if tokens[k]["kind"] == "id" and not tokens[k]["bracket"])
        for k in stmt:
            tokens[k]["target"] = target

    # Ternary selects
    for n, k in enumerate(stmt):
        if tokens[k]["text"] != "?":
            continue
        level = 0
        for back in reversed(stmt[:n]):
            text = tokens[back]["text"]
            if text in CLOSE:
                level += 1
            elif text in OPEN:
                if level == 0:
                    break
                level -= 1
            elif level == 0 and (tokens[back]["assign"] or text in SELECT_ENDS):
                break
            tokens[back]["cond"] = True


def annotate(tokens):
    scopes = [False]
    pending_reset = False
    in_header = False
    header_import = False
    function = None
    stmt = []
    i = 0

    def flush():
        nonlocal pending_reset
        classify_statement(tokens, stmt, scopes[-1] or pending_reset, function)
        if stmt and tokens[stmt[-1]]["text"] == ";":
            pending_reset = False
        stmt.clear()

    while i < len(tokens):
        token = tokens[i]
        text = token["text"]

        # Module and package headers
        if text in ("module", "package") and not stmt:
            in_header, header_import = True, False
        if in_header:
            if text == "import":
                header_import = True
            if text in OPEN:
                i = group_end(tokens, i) + 1
                continue
            if text == ";":
                in_header = header_import
                header_import = False
            i += 1
            continue

        # Functions
        # Integer functions only size the hardware, so their bodies are skipped.
        if text == "function" and not stmt:
            end = next(k for k in range(i, len(tokens)) if tokens[k]["text"] == ";")
            words = [tokens[k]["text"] for k in range(i + 1, end)]
            words = [w for w in words if w not in ("automatic", "static")]
            if words[0] in ("int", "integer", "shortint", "longint"):
                i = next(k for k in range(end, len(tokens)) if tokens[k]["text"] == "endfunction")
                continue
            function = words[words.index("(") - 1]
            i = end + 1
            continue
        if text == "endfunction":
            function = None

        # Blocks
        if text in BLOCK_WORDS and token["kind"] == "id":
            flush()
            if text == "begin":
                scopes.append(scopes[-1] or pending_reset)
                pending_reset = False
            elif text == "end":
                scopes.pop()
            elif text == "else":
                pending_reset = False
            i += 1
            if i < len(tokens) and tokens[i]["text"] == ":" and text in ("begin", "end"):
                i += 2
            continue

        # Headers
        if not stmt and text in ("if", "case", "casez", "casex", "while", "for", "repeat",
                                 "always_ff", "always_comb", "always_latch", "always",
                                 "unique", "unique0", "priority", "foreach"):
            if text in ("unique", "unique0", "priority", "always_comb", "always_latch"):
                i += 1
                continue
            start = i + 1 if tokens[i + 1]["text"] == "(" else i + 2
            end = group_end(tokens, start)
            header = [tokens[k]["text"] for k in range(start, end + 1)]
            stmt[:] = list(range(start, end + 1))
            classify_statement(tokens, stmt, scopes[-1] or pending_reset, function)
            for k in stmt:
                tokens[k]["cond"] = text in ("if", "case", "casez", "casex", "while")
                tokens[k]["skip"] = not tokens[k]["cond"]
                tokens[k]["target"] = ()
            stmt.clear()
            pending_reset = header == ["(", "!", "rst_n", ")"]
            i = end + 1
            continue

        # Statements and case labels
        stmt.append(i)
        depth = sum(tokens[k]["text"] in OPEN for k in stmt) \
            - sum(tokens[k]["text"] in CLOSE for k in stmt)
        if depth == 0 and (text == ";" or text == ":" and not any(tokens[k]["text"] == "?"
                                                                  for k in stmt)):
            if text == ":":
                for k in stmt:
                    tokens[k]["skip"] = True
                stmt.clear()
            else:
                flush()
        i += 1
    flush()


def binary(tokens, k):
    return k > 0 and (tokens[k - 1]["kind"] in ("id", "num") or tokens[k - 1]["text"] in CLOSE)


def one_follows(tokens, k):
    rest = [t["text"] for t in tokens[k + 1:k + 5]]
    if rest and ONE.match(rest[0]) and tokens[k + 1]["kind"] == "num":
        return True
    return len(rest) == 4 and rest[1:] == ["'(", "1", ")"]


def applies(tokens, k, old):
    token = tokens[k]
    if token["skip"] or token["bracket"] or token["text"] != old:
        return False
    if old == "<=":
        return not token["assign"]
    if old in ("+", "-"):
        return binary(tokens, k) and one_follows(tokens, k)
    if old == "!":
        return not binary(tokens, k)
    return True


def control_name(name, bits, steps):
    words = [w for w in name.lower().strip("[]").split("_")
             if w and not re.fullmatch(r"[qd]\d*", w)]
    if not words or words in (["head"], ["tail"]):
        return bool(words)
    if words[-1] in CONTROL_WORDS or words[-1].endswith(("valid", "ready")):
        return True
    if name.strip("[]") in steps:
        return True
    return name in bits and words[-1] not in DATA_WORDS


def steppers(text):
    found = set()
    for m in re.finditer(r"(\w+)(?:\[[^]]*\])?\s*<=([^;]*);", text):
        step = rf"\b{m.group(1)}\b(?:\[[^]]*\])?\s*[-+]\s*(?:\d*'[bdh]|\w+'\()?1\b"
        if re.search(step, m.group(2)):
            found.add(m.group(1))
    return found


def single_bits(text):
    return {name.strip() + ("[]" if m.group(1) else "")
            for m in SINGLE_BIT.finditer(text) for name in m.group(2).split(",")}


def candidates(list_file):
    pool = []
    files = rtl_files(list_file)
    ports = {}
    for path in files:
        blank = blank_comments(path.read_text())
        for name in re.findall(r"\bmodule\s+(\w+)", blank):
            ports[name] = single_bits(blank)
    for path in files:
        rel = path.resolve().relative_to(ROOT).as_posix()
        owner = owning_unit(rel)
        if owner is None:
            continue
        text = path.read_text()
        lines = text.split("\n")
        blank = blank_comments(text)
        bits = single_bits(blank)
        steps = steppers(blank)
        tokens = tokenize(blank)
        annotate(tokens)
        seen = set()
        for old, new in OPERATORS:
            for k, token in enumerate(tokens):
                if token["line"] in seen or not applies(tokens, k, old):
                    continue
                seen.add(token["line"])
                source = lines[token["line"] - 1]
                mutated = source[:token["col"]] + new + source[token["col"] + len(old):]
                if token["module"]:
                    judge = (ports.get(token["module"], set()), set())
                else:
                    judge = (bits, steps)
                control = token["cond"] or token["reset"] \
                    or any(control_name(name, *judge) for name in token["target"] if name)
                pool.append({"unit": owner[0], "test": owner[1], "file": rel,
                             "line": token["line"], "old": source.strip(),
                             "new": mutated.strip(),
                             "class": "control" if control else "datapath"})
    return sorted(pool, key=lambda row: (row["file"], row["line"]))


def shuffle(keys, seed):
    stream = b"".join(hashlib.sha256(f"{seed}/{n}".encode()).digest() for n in range(1 << 15))
    with tempfile.NamedTemporaryFile() as source:
        source.write(stream)
        source.flush()
        result = subprocess.run(["shuf", f"--random-source={source.name}"], check=True,
                                input="".join(f"{key}\n" for key in keys),
                                capture_output=True, text=True)
    return result.stdout.split()


# DRAW
# One shuffle of the whole pool. Rows are taken in shuffled order, first at
# most an even share per unit and class. The remainder goes to the units with
# the fewest rows so far, and the share is raised only if that is not enough.
def draw(pool, per_class, seed):
    units = sorted({row["unit"] for row in pool})
    keyed = {f"{row['file']}:{row['line']}": row for row in pool}
    order = [keyed[key] for key in shuffle(sorted(keyed), seed)]
    share = max(per_class // len(units), 1)
    passes = [(share, False)] + [(cap, balance) for cap in range(share + 1, per_class + 1)
                                 for balance in (True, False)]
    taken = []
    for cls in ("control", "datapath"):
        count = {unit: 0 for unit in units}
        for cap, balance in passes:
            for row in order:
                total = {unit: sum(r["unit"] == unit for r in taken) for unit in units}
                if sum(count.values()) == per_class:
                    break
                if row["class"] != cls or row in taken or count[row["unit"]] >= cap:
                    continue
                if balance and total[row["unit"]] > min(total.values()):
                    continue
                taken.append(row)
                count[row["unit"]] += 1
    return taken


# PRUNE
# A row whose line text still stands once in its file, white space aside,
# follows it to its new line number and spacing. A row whose text is gone from
# the file leaves the table.
def folded(line):
    return " ".join(line.split())


def respaced(old, new, current):
    old_folded, new_folded = folded(old), folded(new)
    head = 0
    while head < min(len(old_folded), len(new_folded)) and old_folded[head] == new_folded[head]:
        head += 1
    tail = 0
    while (tail < min(len(old_folded), len(new_folded)) - head
           and old_folded[-1 - tail] == new_folded[-1 - tail]):
        tail += 1
    # Map positions of the folded text onto the spaced line.
    places = []
    k = 0
    while k < len(current):
        places.append(k)
        if current[k].isspace():
            while k < len(current) and current[k].isspace():
                k += 1
        else:
            k += 1
    places.append(len(current))
    start = places[head]
    end = places[len(old_folded) - tail]
    return current[:start] + new_folded[head:len(new_folded) - tail] + current[end:]


def prune(table_path):
    lines = table_path.read_text().splitlines()
    header = [line for line in lines if line.startswith("#")]
    rows = [dict(zip(COLUMNS, line.split("\t"))) for line in lines
            if line and not line.startswith("#")][1:]
    kept = []
    gone = []
    for row in rows:
        path = ROOT / row["file"]
        text = path.read_text().splitlines() if path.exists() else []
        places = [n + 1 for n, line in enumerate(text) if folded(line) == folded(row["old"])]
        if len(places) == 1 or int(row["line"]) in places:
            number = int(row["line"]) if int(row["line"]) in places else places[0]
            current = text[number - 1].strip()
            kept.append(dict(row, line=str(number), old=current,
                             new=respaced(row["old"], row["new"], current)))
        else:
            gone.append(row["id"])
    if gone:
        header.append(f"# pruned: {', '.join(gone)} left the table, their line is gone")
    with open(table_path, "w") as table:
        for line in header:
            table.write(line + "\n")
        table.write("\t".join(COLUMNS) + "\n")
        for row in kept:
            table.write("\t".join(str(row[c]) for c in COLUMNS) + "\n")
    print(f"{len(gone)} rows pruned, {len(kept)} kept")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--add", type=int, default=0,
                        help="later draw of this many further rows, half control")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--output", type=Path, default=TABLE)
    parser.add_argument("--files", nargs="+", default=None,
                        help="draw only from these RTL files, for a later draw over changed files")
    parser.add_argument("--test", default=None,
                        help="the make target that must catch the drawn rows, for a draw over proved files")
    parser.add_argument("--list", action="store_true", help="print the candidate pool only")
    parser.add_argument("--prune", action="store_true",
                        help="drop rows whose line is gone and follow lines that moved")
    args = parser.parse_args()

    if args.prune:
        return prune(args.output)

    pool = candidates(ROOT / "rtl" / "rpa.f")
    if args.files:
        unknown = set(args.files) - {row["file"] for row in pool}
        if unknown:
            sys.exit(f"no candidate line in {', '.join(sorted(unknown))}")
        pool = [row for row in pool if row["file"] in args.files]
    if args.list:
        for row in pool:
            print("\t".join(str(row[c]) for c in ("unit", "class", "file", "line", "old", "new")))
        return 0

    # Later draws add rows and never change or reorder the earlier ones.
    header = [BANNER]
    rows = []
    if args.output.exists():
        if not args.add:
            sys.exit(f"{args.output} exists, a later draw needs --add")
        lines = args.output.read_text().splitlines()
        header = [line for line in lines if line.startswith("#")]
        rows = [dict(zip(COLUMNS, line.split("\t"))) for line in lines
                if line and not line.startswith("#")][1:]
    number = sum(line.startswith("# draw ") for line in header) + 1
    count = args.add or args.count
    seed = f"{SEED} {number}"
    used = {(row["file"], str(row["line"])) for row in rows}
    pool = [row for row in pool if (row["file"], str(row["line"])) not in used]
    fresh = draw(pool, count // 2, seed)
    if len(fresh) != 2 * (count // 2):
        sys.exit(f"pool too small for {count} rows")

    first = max((int(row["id"][1:]) for row in rows), default=0) + 1
    scope = f", files {' '.join(sorted(args.files))}" if args.files else ""
    if args.test:
        scope += f", test {args.test}"
        fresh = [dict(row, test=args.test) for row in fresh]
    header.append(f"# draw {number}: seed \"{seed}\", {len(fresh)} rows from M{first:02d}{scope}")
    for n, row in enumerate(fresh, start=first):
        rows.append(dict(row, id=f"M{n:02d}", status=""))
    with open(args.output, "w") as table:
        for line in header:
            table.write(line + "\n")
        table.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            table.write("\t".join(str(row[c]) for c in COLUMNS) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
