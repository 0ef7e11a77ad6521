#!/usr/bin/env python3
import re
import sys
from pathlib import Path

# TOKENS
TOKEN_RE = re.compile(
    r"(?P<space>\s+)"
    r"|(?P<comment>//[^\n]*|/\*.*?\*/)"
    r"|(?P<string>\"(?:\\.|[^\"\\])*\")"
    r"|(?P<number>(?:\d[\d_]*)?'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ?_]+|'[01xXzZ](?![\w'])|\d[\d_]*)"
    r"|(?P<name>[A-Za-z_$][\w$]*)"
    r"|(?P<directive>`\w+)"
    r"|(?P<op><<<=|>>>=|<<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|->|=>|\+:|-:|::|\+\+|--|\*\*"
    r"|[-+*/%&|^~!<>=?:;,.()\[\]{}#@'])",
    re.S,
)

OPENING = {"(": ")", "[": "]", "{": "}"}
CLOSING = {")", "]", "}"}
OPERAND_END = {"name", "number"}

# Keywords that open a statement which is never mutated.
SKIPPED_STATEMENTS = {
    "module", "import", "export", "localparam", "parameter", "typedef", "logic", "wire",
    "reg", "bit", "byte", "int", "integer", "shortint", "longint", "genvar", "input", "output",
    "inout", "function", "task", "package", "interface", "struct", "enum", "var", "automatic",
    "static", "const", "string", "real", "initial", "final", "assert", "assume", "cover",
    "property", "sequence", "bind", "timeunit", "timeprecision",
}
BLOCK_WORDS = {
    "begin", "end", "endcase", "endfunction", "endmodule", "endgenerate", "endtask", "else",
    "generate", "always_latch", "fork", "join", "endpackage",
}


class Token:
    __slots__ = ("kind", "text", "start", "end", "line")

    def __init__(self, kind, text, start, end, line):
        self.kind = kind
        self.text = text
        self.start = start
        self.end = end
        self.line = line


class Region:
    """Tokens of one expression that may be mutated."""

    def __init__(self, kind, first, last, target, flop):
        self.kind = kind  # cond, rhs or return
        self.first = first  # index of the first token
        self.last = last  # index one past the last token
        self.target = target  # names that tell control from data
        self.flop = flop  # reset or plain inside always_ff, else empty


def tokenize(text):
    tokens = []
    line_starts = [0] + [m.end() for m in re.finditer("\n", text)]
    line = 0
    position = 0
    while position < len(text):
        match = TOKEN_RE.match(text, position)
        if not match:
            raise ValueError(f"cannot read character {text[position]!r} at offset {position}")
        kind = match.lastgroup
        if kind not in ("space", "comment"):
            while line + 1 < len(line_starts) and line_starts[line + 1] <= position:
                line += 1
            tokens.append(Token(kind, match.group(), position, match.end(), line + 1))
        position = match.end()
    return tokens


# PARSER
class Parser:
    """Finds the expressions of assignments, conditions and returns."""

    def __init__(self, tokens):
        self.tokens = tokens
        self.regions = []
        self.stack = []  # open blocks as (begin or case, flop kind)
        self.next_flop = ""
        self.parameters = []
        self.function_name = ""

    def text(self, index):
        return self.tokens[index].text if index < len(self.tokens) else ""

    def matching(self, index):
        """Index of the bracket that closes the one at index."""
        depth = 0
        for position in range(index, len(self.tokens)):
            text = self.tokens[position].text
            if text in OPENING:
                depth += 1
            elif text in CLOSING:
                depth -= 1
                if depth == 0:
                    return position
        raise ValueError(f"unbalanced bracket on line {self.tokens[index].line}")

    def statement_end(self, index):
        """Index of the semicolon that ends the statement starting at index."""
        depth = 0
        for position in range(index, len(self.tokens)):
            text = self.tokens[position].text
            if text in OPENING:
                depth += 1
            elif text in CLOSING:
                depth -= 1
            elif text == ";" and depth == 0:
                return position
        return len(self.tokens)

    def lvalue_end(self, index):
        """Index after an assignable name, or None."""
        if self.text(index) == "{":
            return self.matching(index) + 1
        if self.tokens[index].kind != "name":
            return None
        position = index + 1
        while position < len(self.tokens):
            text = self.text(position)
            if text == "[":
                position = self.matching(position) + 1
            elif text == "." and self.tokens[position + 1].kind == "name":
                position += 2
            else:
                return position
        return None

    def label_colon(self, index):
        """Index of the colon ending a case item label that starts at index, or None."""
        depth = 0
        for position in range(index, len(self.tokens)):
            text = self.tokens[position].text
            if text in OPENING:
                depth += 1
            elif text in CLOSING:
                depth -= 1
            elif depth == 0 and text == ":":
                return position
            elif depth == 0 and text in ("=", "<=", ";", "begin", "?"):
                return None
        return None

    def names(self, first, last):
        return outer_names(self.tokens, first, last)

    def flop(self):
        return self.stack[-1][1] if self.stack else ""

    def add(self, kind, first, last, target):
        if first < last:
            self.regions.append(Region(kind, first, last, target, self.flop()))

    def run(self):
        index = 0
        count = len(self.tokens)
        while index < count:
            token = self.tokens[index]
            text = token.text

            # blocks and their labels
            if text in BLOCK_WORDS:
                if text in ("begin", "fork"):
                    self.stack.append(("begin", self.next_flop or self.flop()))
                    self.next_flop = ""
                elif text in ("end", "join") and self.stack:
                    self.stack.pop()
                elif text == "endcase" and self.stack:
                    self.stack.pop()
                index += 1
                if self.text(index) == ":" and text in ("begin", "end", "fork", "join"):
                    index += 2
                continue

            if text == "function":
                end = self.statement_end(index)
                header = index
                while header < end and self.text(header) != "(":
                    header += 1
                self.function_name = self.text(header - 1)
                index = end + 1
                continue

            # Flops with a reset hold control state, flops without one hold data.
            if text in ("always_ff", "always"):
                index += 1
                self.next_flop = "plain"
                if self.text(index) == "@":
                    index += 1
                    if self.text(index) == "(":
                        closing = self.matching(index)
                        if any(self.text(position) == "negedge" for position in range(index, closing)):
                            self.next_flop = "reset"
                        index = closing + 1
                    else:
                        index += 1
                continue

            if text == "always_comb":
                self.next_flop = ""
                index += 1
                continue

            if text in ("unique", "unique0", "priority"):
                index += 1
                continue

            if text in ("case", "casez", "casex"):
                index = self.matching(index + 1) + 1
                self.stack.append(("case", self.flop()))
                continue

            if text in ("for", "while", "repeat", "foreach"):
                index = self.matching(index + 1) + 1
                continue

            if text == "if":
                opening = index + 1
                closing = self.matching(opening)
                self.add("cond", opening + 1, closing, self.names(opening + 1, closing))
                index = closing + 1
                continue

            if text == "default":
                index += 1
                if self.text(index) == ":":
                    index += 1
                continue

            if text == "return":
                end = self.statement_end(index)
                self.add("return", index + 1, end, [self.function_name])
                index = end + 1
                continue

            if text == "assign":
                end = self.statement_end(index)
                lvalue_end = self.lvalue_end(index + 1)
                if lvalue_end is not None and self.text(lvalue_end) == "=":
                    self.add("rhs", lvalue_end + 1, end, self.names(index + 1, lvalue_end))
                index = end + 1
                continue

            if token.kind == "directive":
                index += 1
                continue

            if text in SKIPPED_STATEMENTS:
                end = self.statement_end(index)
                if text in ("localparam", "parameter"):
                    self.parameters.append((index, end))
                index = end + 1
                continue

            # case item label
            if self.stack and self.stack[-1][0] == "case":
                colon = self.label_colon(index)
                if colon is not None:
                    index = colon + 1
                    continue

            # procedural assignment
            if token.kind == "name" or text == "{":
                lvalue_end = self.lvalue_end(index)
                if lvalue_end is not None and self.text(lvalue_end) in ("=", "<="):
                    end = self.statement_end(index)
                    self.add("rhs", lvalue_end + 1, end, self.names(index, lvalue_end))
                    index = end + 1
                    continue

            # declarations, instances and anything else
            index = self.statement_end(index) + 1


def outer_names(tokens, first, last):
    """Names outside index brackets, so that loop indices do not count."""
    found = []
    depth = 0
    for token in tokens[first:last]:
        if token.text == "[":
            depth += 1
        elif token.text == "]":
            depth -= 1
        elif token.kind == "name" and depth == 0:
            found.append(token.text)
    return found


# CONTEXT OF EACH TOKEN
def annotate(tokens, region):
    """Depth, index, cast and replication flags for the tokens of one region."""
    closing_of = {}
    openings = []
    for position in range(region.first, region.last):
        text = tokens[position].text
        if text in OPENING:
            openings.append(position)
        elif text in CLOSING and openings:
            closing_of[openings.pop()] = position

    depth = 0
    stack = []
    info = {}
    for position in range(region.first, region.last):
        token = tokens[position]
        text = token.text
        if text in CLOSING:
            depth -= 1
            if stack:
                stack.pop()
        previous = tokens[position - 1] if position > 0 else None
        following = tokens[position + 1] if position + 1 < len(tokens) else None
        binary = previous is not None and (
            previous.kind in OPERAND_END or previous.text in CLOSING) and position > region.first
        info[position] = {
            "depth": depth,
            "in_index": "[" in stack or "width" in stack,
            "binary": binary,
            "replication": text.isdigit() and following is not None and following.text == "{",
            "cast": following is not None and following.text == "'",
        }
        if text in OPENING:
            depth += 1
            closing = closing_of.get(position)

            # A parenthesised width in front of a cast is treated like an index.
            if text == "(" and closing is not None and closing + 1 < len(tokens) \
                    and tokens[closing + 1].text == "'":
                stack.append("width")
            else:
                stack.append(text)
    return info


# OPERATORS
def same_line(tokens, first, last, line):
    return all(tokens[position].line == line for position in range(first, last + 1))


def invert_condition(source, tokens, region, info, line):
    if region.kind != "cond":
        return None
    opening, closing = region.first - 1, region.last
    if not same_line(tokens, opening, closing, line):
        return None
    inner = tokens[region.first:region.last]
    if len(inner) == 2 and inner[0].text == "!" and inner[1].kind == "name":
        return [(inner[0].start, inner[0].end, "")]
    if len(inner) == 1:
        return [(inner[0].start, inner[0].start, "!")]
    return [(inner[0].start, inner[0].start, "!("), (inner[-1].end, inner[-1].end, ")")]


def swap_token(pairs, need_binary=False, allow_index=False):

    def operator(source, tokens, region, info, line):
        for position in range(region.first, region.last):
            token = tokens[position]
            if token.line != line or token.text not in pairs:
                continue
            context = info[position]
            if context["in_index"] and not allow_index:
                continue
            if need_binary and not context["binary"]:
                continue
            return [(token.start, token.end, pairs[token.text])]
        return None

    return operator


def operand_stop(tokens, region, info, position):
    """Index after the operand that follows the operator at position."""
    depth = info[position]["depth"]
    for following in range(position + 1, region.last):
        context = info[following]
        text = tokens[following].text
        if context["depth"] < depth:
            return following
        if context["depth"] == depth and text in ("&&", "||", "?", ":", ",", ";"):
            return following
    return region.last


def drop_term(source, tokens, region, info, line):
    choices = [position for position in range(region.first, region.last)
               if tokens[position].line == line and tokens[position].text in ("&&", "||")]
    if not choices:
        return None
    lowest = min(info[position]["depth"] for position in choices)
    position = [choice for choice in choices if info[choice]["depth"] == lowest][-1]
    stop = operand_stop(tokens, region, info, position)
    if stop == position + 1 or not same_line(tokens, position, stop - 1, line):
        return None
    start = tokens[position].start
    if position > region.first and tokens[position - 1].line == line:
        start = tokens[position - 1].end
    return [(start, tokens[stop - 1].end, "")]


def swap_arms(source, tokens, region, info, line):
    for position in range(region.first, region.last):
        if tokens[position].line != line or tokens[position].text != "?":
            continue
        depth = info[position]["depth"]
        nested = 0
        colon = None
        for following in range(position + 1, region.last):
            if info[following]["depth"] != depth:
                continue
            text = tokens[following].text
            if text == "?":
                nested += 1
            elif text == ":":
                if nested == 0:
                    colon = following
                    break
                nested -= 1
        if colon is None:
            continue
        stop = region.last
        for following in range(colon + 1, region.last):
            if info[following]["depth"] < depth or (
                    info[following]["depth"] == depth and tokens[following].text in (",", ";")):
                stop = following
                break
        if colon == position + 1 or stop == colon + 1:
            continue
        if not same_line(tokens, position, stop - 1, line):
            continue
        true_arm = source[tokens[position + 1].start:tokens[colon - 1].end]
        false_arm = source[tokens[colon + 1].start:tokens[stop - 1].end]
        if true_arm == false_arm:
            continue
        return [(tokens[position + 1].start, tokens[colon - 1].end, false_arm),
                (tokens[colon + 1].start, tokens[stop - 1].end, true_arm)]
    return None


CONSTANTS = {"1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1", "'1": "'0"}

LITERAL_RE = re.compile(r"^(\d*)'([sS]?)([bBoOdDhH])([0-9a-fA-F_]+)$")
BASES = {"b": 2, "o": 8, "d": 10, "h": 16}


def literal_plus_one(text):
    if re.fullmatch(r"\d[\d_]*", text):
        return str(int(text.replace("_", "")) + 1)
    match = LITERAL_RE.match(text)
    if not match:
        return None
    width, signed, base, digits = match.groups()
    radix = BASES[base.lower()]
    value = int(digits.replace("_", ""), radix)
    limit = (1 << int(width)) if width else None
    value = value + 1 if limit is None or value + 1 < limit else value - 1
    if value < 0:
        return None
    if radix == 2:
        digits = format(value, "b").zfill(len(digits.replace("_", "")))
    elif radix == 8:
        digits = format(value, "o")
    elif radix == 16:
        digits = format(value, "X" if digits.isupper() else "x")
    else:
        digits = str(value)
    return f"{width}'{signed}{base}{digits}"


def off_by_one(source, tokens, region, info, line):
    for position in range(region.first, region.last):
        token = tokens[position]
        if token.line != line or token.kind != "number" or token.text in CONSTANTS:
            continue
        context = info[position]
        if context["in_index"] or context["replication"] or context["cast"]:
            continue
        changed = literal_plus_one(token.text)
        if changed and changed != token.text:
            return [(token.start, token.end, changed)]
    return None


OPERATORS = [
    ("invert condition", invert_condition),
    ("== <-> !=", swap_token({"==": "!=", "!=": "=="}, allow_index=True)),
    ("< <-> <=", swap_token({"<": "<=", "<=": "<", ">": ">=", ">=": ">"})),
    ("+ <-> -", swap_token({"+": "-", "-": "+"}, need_binary=True)),
    ("& <-> |", swap_token({"&": "|", "|": "&"}, need_binary=True)),
    ("drop a term", drop_term),
    ("swap mux arms", swap_arms),
    ("constant 0/1", swap_token(CONSTANTS)),
    ("literal off by one", off_by_one),
]


# CONTROL OR DATA
# Units that do no pixel arithmetic.
CONTROL_UNITS = {"ctrl", "align"}

CONTROL_WORDS = {
    "valid", "ready", "take", "taken", "accept", "accepted", "push", "pop", "state", "count",
    "counter", "cnt", "ptr", "pointer", "addr", "address", "abort", "idle", "fault", "faults",
    "event", "events", "sof", "eol", "eof", "mark", "credit", "credits", "reserved", "enable",
    "busy", "pending", "outstanding", "full", "empty", "start", "done", "flip", "clear",
    "error", "err", "len", "burst", "resp", "stall", "hold", "wait", "timer", "flight", "next",
    "regs", "ctrl", "index", "bank", "ctx", "tag", "stamp", "commit", "req",
    "grant", "slot", "slots", "fill", "drain", "phase", "init", "cycle", "cycles", "fetch",
    "strobe", "strb", "beats", "seen", "dropped", "kept", "passed", "release", "irq", "status",
    "written", "expected", "mismatch", "late", "early", "missing", "skip", "flush", "bypass",
    "en", "we", "ce", "wen", "ren", "entry", "increment", "gap", "read", "write", "sel", "select",
}
DATA_WORDS = {
    "px", "pixel", "pixels", "value", "values", "sum", "diff", "delta", "prod", "product",
    "coef", "coeff", "gain", "weight", "lut", "curve", "r", "g", "b", "u", "v", "luma",
    "chroma", "cb", "cr", "mean", "grad", "dark", "black", "level", "interp", "blend", "mix",
    "frac", "slope", "base", "data", "syndrome", "parity", "code", "mantissa", "exponent",
    "shade", "scale", "clip", "rgb", "raw", "hdr", "ratio", "noise", "thresh", "threshold",
    "knee", "tap", "taps", "window", "centre", "pair", "acc", "csc", "green", "red", "blue",
    "channel", "sample", "estimate", "defect", "correction", "result", "high", "low", "word",
}
SUFFIX_WORDS = {"q", "d", "s", "m", "t", "n"}  # stage and register suffixes
AXI_CONTROL_RE = re.compile(
    r"^(aw|ar|w|r|b)(id|addr|len|size|burst|lock|cache|prot|qos|valid|ready|last|strb|resp)$")


def words(names):
    found = []
    for name in names:
        found.extend(part for part in re.split(r"[_.$\d]+", name.lower()) if part)
    return found


def is_control(names):
    for word in words(names):
        if word in CONTROL_WORDS or word.rstrip("s") in CONTROL_WORDS or AXI_CONTROL_RE.match(word):
            return True
        if any(word.endswith(suffix) and word != suffix
               for suffix in ("valid", "ready", "last", "addr", "len")):
            return True
    return False


def is_data(names):
    return any(word in DATA_WORDS or word.rstrip("s") in DATA_WORDS for word in words(names))


def head_kind(names):
    """Kind named by the last telling word of the assigned name, or None."""
    for word in reversed(words(names)):
        if word in SUFFIX_WORDS:
            continue
        if is_control([word]):
            return "control"
        if is_data([word]):
            return "data"
    return None


def classify(tokens, region, control_unit):
    """Kind of the expression that the fault lands in."""
    if control_unit:
        return "control"
    expression = outer_names(tokens, region.first, region.last)
    if region.kind == "cond":
        return "data" if is_data(expression) and not is_control(expression) else "control"
    kind = head_kind(region.target[:1])
    if kind:
        return kind
    if region.flop:
        return "control" if region.flop == "reset" else "data"
    return "control" if is_control(expression) else "data"


# CANDIDATES
def skipped_region(tokens, region, in_function):
    names = [token.text for token in tokens[region.first:region.last] if token.kind == "name"]
    signals = [name for name in names if not name.isupper() and not name.startswith("$")]

    # Asynchronous reset templates and elaboration-time conditions are not logic.
    if region.kind == "cond":
        texts = [token.text for token in tokens[region.first:region.last]]
        if texts in (["!", "rst_n"], ["rst_n"]) or not signals:
            return True
    if in_function and not signals:
        return True
    return False


def function_spans(tokens):
    """Start, end and name of every function."""
    spans = []
    start = None
    for position, token in enumerate(tokens):
        if token.text == "function":
            start = position
        elif token.text == "endfunction" and start is not None:
            header = start
            while tokens[header].text not in ("(", ";"):
                header += 1
            spans.append((start, position, tokens[header - 1].text))
            start = None
    return spans


def constant_functions(tokens, spans, parameters):
    """Functions called only while parameters are worked out."""
    calls = {}
    for position, token in enumerate(tokens[:-1]):
        if token.kind != "name" or tokens[position + 1].text != "(":
            continue
        caller = next((name for start, end, name in spans if start < position < end), None)
        if caller == token.text:
            continue
        in_parameter = any(first <= position < last for first, last in parameters)
        calls.setdefault(token.text, []).append("" if in_parameter else caller)
    names = {name for _, _, name in spans}
    constant = set()
    changed = True
    while changed:
        changed = False
        for name in names - constant:
            sites = calls.get(name, [])
            if sites and all(site == "" or site in constant for site in sites):
                constant.add(name)
                changed = True
    return constant


def mutate_line(source, tokens, regions, line):
    for name, operator in OPERATORS:
        for region, info in regions:
            edits = operator(source, tokens, region, info, line)
            if not edits:
                continue
            changed = source
            for start, end, text in sorted(edits, reverse=True):
                changed = changed[:start] + text + changed[end:]
            old = source.splitlines()[line - 1]
            new = changed.splitlines()[line - 1]
            if old != new and new.strip():
                return name, region, new
    return None


def file_candidates(path, control_unit):
    source = path.read_text()
    tokens = tokenize(source)
    parser = Parser(tokens)
    parser.run()
    spans = function_spans(tokens)
    constant = constant_functions(tokens, spans, parser.parameters)

    by_line = {}
    for region in parser.regions:
        function = next((name for start, end, name in spans if start < region.first < end), None)
        if function in constant:
            continue
        if skipped_region(tokens, region, function is not None):
            continue
        info = annotate(tokens, region)
        for line in sorted({tokens[position].line for position in range(region.first, region.last)}):
            by_line.setdefault(line, []).append((region, info))

    lines = source.splitlines()
    for line in sorted(by_line):
        text = lines[line - 1]
        if "\t" in text or re.search(r"\$(display|error|fatal|warning|info)", text):
            continue
        result = mutate_line(source, tokens, by_line[line], line)
        if result is None:
            continue
        operator, region, new = result
        yield line, classify(tokens, region, control_unit), operator, text.strip(), new.strip()


def read_file_list(repo, list_file, seen):
    files = []
    for raw in (repo / list_file).read_text().splitlines():
        entry = raw.split("//")[0].split("#")[0].strip()
        if not entry:
            continue
        if entry.startswith("-f "):
            files.extend(read_file_list(repo, entry[3:].strip(), seen))
        elif entry.endswith((".sv", ".v")) and entry not in seen:
            seen.add(entry)
            files.append(entry)
    return files


def candidates(repo):
    """Prints unit, kind, file, line, old text, new text and operator of every candidate."""
    repo = Path(repo)
    for relative in read_file_list(repo, "rtl/da_top.f", set()):
        parts = Path(relative).parts
        if len(parts) < 3 or parts[0] != "rtl" or parts[1] == "top":
            continue
        if relative.endswith("_pkg.sv"):
            continue
        unit = parts[1]
        control_unit = unit in CONTROL_UNITS
        for line, kind, operator, old, new in file_candidates(repo / relative, control_unit):
            print("\t".join([unit, kind, relative, str(line), old, new, operator]))


def sources(repo):
    """Prints the RTL files of the top level with absolute paths."""
    repo = Path(repo).resolve()
    for relative in read_file_list(repo, "rtl/da_top.f", set()):
        print(repo / relative)


def apply(path, line, old, new):
    path = Path(path)
    lines = path.read_text().split("\n")
    number = int(line)
    if number > len(lines) or lines[number - 1].strip() != old:
        return 3
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + new
    path.write_text("\n".join(lines))
    return 0


def follow(table, repo):
    """Moves rows whose old text now sits, exactly once, on another line of the same file."""
    table = Path(table)
    repo = Path(repo)
    lines = table.read_text().split("\n")
    gone = 0
    for index, row in enumerate(lines):
        fields = row.split("\t")
        if row.startswith("#") or len(fields) < 7 or fields[0] == "id":
            continue
        identifier, relative, number, old = fields[0], fields[1], fields[2], fields[4]
        path = repo / relative
        source = path.read_text().split("\n") if path.exists() else []
        if number.isdigit() and int(number) <= len(source) and source[int(number) - 1].strip() == old:
            continue
        matches = [position + 1 for position, text in enumerate(source) if text.strip() == old]
        if len(matches) == 1:
            print(f"{identifier}: {relative} line {number} moved to {matches[0]}")
            fields[2] = str(matches[0])
            lines[index] = "\t".join(fields)
        else:
            print(f"{identifier}: {relative} line {number} gone")
            gone += 1
    table.write_text("\n".join(lines))
    return 1 if gone else 0


USAGE = """usage: mutate.py candidates REPO
       mutate.py sources REPO
       mutate.py apply FILE LINE OLD NEW
       mutate.py follow TABLE REPO
"""


def main(arguments):
    if len(arguments) == 2 and arguments[0] == "candidates":
        candidates(arguments[1])
        return 0
    if len(arguments) == 2 and arguments[0] == "sources":
        sources(arguments[1])
        return 0
    if len(arguments) == 3 and arguments[0] == "follow":
        return follow(arguments[1], arguments[2])
    if len(arguments) == 5 and arguments[0] == "apply":
        return apply(*arguments[1:])
    sys.stderr.write(USAGE)
    return 2


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
