#!/usr/bin/env python3
# Mutant line draw

import argparse
import hashlib
import re
import subprocess
import sys
from dataclasses import dataclass, field
from pathlib import Path

from table import (
    DOCUMENT,
    DRAW_COLUMNS,
    DRAWS_TITLE,
    REMOVED_COLUMNS,
    REMOVED_TITLE,
    ROOT,
    ROW_COLUMNS,
    ROWS_TITLE,
    Row,
    TableError,
    format_table,
    literal,
    read_document,
    row_cells,
    section_span,
)

RANDOM_SOURCE = Path(__file__).resolve().parent / "random_source.bin"
UNITS_DIR = "rtl/units"
FIRST_DRAW = 30
ROW_WIDTHS = [4, 10, 22, 4, 6, 10, 40, 40, 14, 12]

# Operators in their fixed order
OPERATORS = [
    ("eq-to-ne", "``==`` becomes ``!=``"),
    ("ne-to-eq", "``!=`` becomes ``==``"),
    ("and-to-or", "``&&`` becomes ``||``"),
    ("or-to-and", "``||`` becomes ``&&``"),
    ("lt-to-le", "``<`` becomes ``<=``"),
    ("le-to-lt", "``<=`` as a comparison becomes ``<``"),
    ("gt-to-ge", "``>`` becomes ``>=``"),
    ("ge-to-gt", "``>=`` becomes ``>``"),
    ("add-to-sub", "binary ``+`` becomes ``-``"),
    ("sub-to-add", "binary ``-`` becomes ``+``"),
    ("bitand-to-bitor", "binary ``&`` becomes ``|``"),
    ("bitor-to-bitand", "binary ``|`` becomes ``&``"),
    ("drop-not", "a logical ``!`` is removed"),
    ("drop-invert", "a bitwise ``~`` is removed"),
    ("flip-constant", "``1'b0``, ``1'b1``, ``'0`` or ``'1`` takes the other value"),
    ("off-by-one", "a number other than a width or a bit index is one higher, or one lower at its maximum"),
    ("swap-arms", "the two arms of a ``?:`` change places"),
    ("negate-if", "the condition of an ``if`` is inverted"),
    ("hold-value", "a nonblocking assignment keeps the register's old value"),
]
OPERATOR_NAMES = [name for name, _ in OPERATORS]

# Tokens, longest operators first
TOKEN_PATTERN = re.compile(
    r"""
    (?P<space>\s+)
  | (?P<string>"(?:[^"\\]|\\.)*")
  | (?P<based>(?:\d+\s*)?'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+)
  | (?P<fill>'[01xXzZ](?![0-9a-zA-Z_]))
  | (?P<cast>\d+')
  | (?P<number>\d+(?:\.\d+)?)
  | (?P<word>[A-Za-z_][A-Za-z0-9_$]*|\$[A-Za-z_][A-Za-z0-9_$]*|`[A-Za-z_][A-Za-z0-9_]*)
  | (?P<op><<<=|>>>=|<<=|>>=|===|!==|==\?|!=\?|<<<|>>>|->|<=|>=|==|!=|&&|\|\||<<|>>|\+:|-:|::|\+\+|--|\+=|-=|\*=|/=|&=|\|=|\^=|~&|~\||~\^|\^~|\*\*|[-+*/%<>=!~&|^?:;,.(){}\[\]\#@'])
    """,
    re.VERBOSE,
)

KEYWORDS = {
    "always", "always_comb", "always_ff", "always_latch", "assign", "automatic", "begin", "bit", "byte",
    "case", "casex", "casez", "const", "default", "else", "end", "endcase", "endfunction", "endgenerate",
    "endmodule", "endtask", "enum", "final", "for", "foreach", "function", "generate", "genvar", "if",
    "import", "initial", "inout", "input", "int", "integer", "localparam", "logic", "longint", "module",
    "output", "packed", "parameter", "priority", "reg", "repeat", "return", "shortint", "signed", "struct",
    "task", "typedef", "union", "unique", "unique0", "unsigned", "var", "while", "wire",
}
DECLARATION_WORDS = {
    "bit", "byte", "const", "enum", "genvar", "import", "inout", "input", "int", "integer", "localparam",
    "logic", "longint", "output", "parameter", "reg", "shortint", "struct", "typedef", "union", "var", "wire",
}
ASSIGNMENTS = {"=", "<=", "+=", "-=", "*=", "/=", "&=", "|=", "^=", "<<=", ">>="}
OPENERS = {"(": ")", "[": "]", "{": "}"}
CLOSERS = {")", "]", "}"}
OPERAND_ENDS = {")", "]", "}"}
COMPLETE_WORDS = {
    "begin", "end", "endcase", "else", "endfunction", "endmodule", "endgenerate", "endtask",
    "always_comb", "always_ff", "always_latch", "generate", "default",
}

# Parts of a target's name that mark it as control, anywhere in the name or as its last word
CONTROL_PARTS = (
    "valid", "ready", "state", "count", "cnt", "credit", "enable", "busy", "idle", "pending", "full", "empty",
    "grant", "gnt", "fire", "done", "start", "stall", "active", "match", "ptr", "head", "tail", "flight",
    "outstanding", "load", "take", "push", "pop", "accept", "allow", "eligible", "flag", "lock", "wait",
    "select", "running",
)
CONTROL_LAST_WORDS = {
    "en", "we", "re", "go", "ok", "any", "hit", "last", "first", "open", "used", "left", "free", "fail", "failed",
    "error", "err", "write", "read", "clear", "hold", "drop", "kill", "stop", "blocked", "inval", "taken",
}
REGISTER_SUFFIXES = {"q", "d", "o", "i", "n", "ni", "no"}
LOGIC_OPERATORS = {"&&", "||", "!", "==", "!=", "<", ">", ">=", "<=", "===", "!=="}


@dataclass
class Token:
    kind: str
    text: str
    start: int
    end: int


@dataclass
class Candidate:
    unit: str
    file: str
    line: int
    kind: str
    text: str
    mutations: list = field(default_factory=list)

    @property
    def key(self):
        return (self.file, self.text)


class DrawError(Exception):
    pass


def tokenize(text):
    tokens = []
    position = 0
    while position < len(text):
        match = TOKEN_PATTERN.match(text, position)
        if not match:
            raise DrawError(f"cannot read {text[position:]!r}")
        kind = match.lastgroup
        if kind != "space":
            tokens.append(Token(kind, match.group(), match.start(), match.end()))
        position = match.end()
    return tokens


def strip_comments(lines):
    """Blank out comments, keeping the line count and the columns."""
    result = []
    in_block = False
    for line in lines:
        out = []
        index = 0
        in_string = False
        while index < len(line):
            if in_block:
                close = line.find("*/", index)
                if close < 0:
                    out.append(" " * (len(line) - index))
                    index = len(line)
                else:
                    out.append(" " * (close + 2 - index))
                    index = close + 2
                    in_block = False
                continue
            char = line[index]
            if in_string:
                out.append(char)
                if char == "\\" and index + 1 < len(line):
                    out.append(line[index + 1])
                    index += 2
                    continue
                if char == '"':
                    in_string = False
                index += 1
                continue
            if char == '"':
                in_string = True
                out.append(char)
                index += 1
            elif line.startswith("//", index):
                break
            elif line.startswith("/*", index):
                in_block = True
                out.append("  ")
                index += 2
            else:
                out.append(char)
                index += 1
        result.append("".join(out).rstrip())
    return result


def match_close(tokens, open_index):
    depth = 0
    for index in range(open_index, len(tokens)):
        text = tokens[index].text
        if text in OPENERS:
            depth += 1
        elif text in CLOSERS:
            depth -= 1
            if depth == 0:
                return index
    return None


def depth_change(tokens):
    depth = 0
    for token in tokens:
        if token.text in OPENERS:
            depth += 1
        elif token.text in CLOSERS:
            depth -= 1
    return depth


def is_declaration(tokens, index):
    if index >= len(tokens):
        return False
    first = tokens[index]
    if first.text in DECLARATION_WORDS:
        return True
    if first.kind != "word" or first.text in KEYWORDS:
        return False

    # A type name, optional package and dimensions, then an identifier
    position = index + 1
    if position + 1 < len(tokens) and tokens[position].text == "::":
        position += 2
    while position < len(tokens) and tokens[position].text == "[":
        close = match_close(tokens, position)
        if close is None:
            return False
        position = close + 1
    return position < len(tokens) and tokens[position].kind == "word" and tokens[position].text not in KEYWORDS


def protected_spans(tokens, first, last):
    """Mark tokens inside part selects, cast widths and replication counts."""
    protected = set()
    for index in range(first, last):
        text = tokens[index].text
        if text == "[":
            close = match_close(tokens, index)
            if close is None:
                continue
            depth = 0
            is_range = False
            for inner in range(index + 1, close):
                inner_text = tokens[inner].text
                if inner_text in OPENERS:
                    depth += 1
                elif inner_text in CLOSERS:
                    depth -= 1
                elif depth == 0 and inner_text in (":", "+:", "-:"):
                    is_range = True
            if is_range:
                protected.update(range(index, close + 1))
        elif text == "(":
            close = match_close(tokens, index)
            if close is not None and close + 1 < len(tokens) and tokens[close + 1].text == "'":
                protected.update(range(index, close + 2))
        if tokens[index].kind in ("number", "word") and index + 1 < len(tokens) and tokens[index + 1].text == "{":
            protected.add(index)
    return protected


def is_binary(tokens, index):
    if index == 0:
        return False
    before = tokens[index - 1]
    if before.kind in ("word", "number", "based", "fill") and before.text not in KEYWORDS:
        return True
    return before.text in OPERAND_ENDS


def replace(text, changes):
    """Apply (start, end, new) edits to the line text."""
    out = text
    for start, end, new in sorted(changes, reverse=True):
        out = out[:start] + new + out[end:]
    return out


def bump_literal(token):
    text = token.text
    if token.kind == "number":
        if "." in text:
            return None
        return str(int(text) + 1)
    match = re.fullmatch(r"(\d+)?\s*'([sS]?)([bBoOdDhH])\s*([0-9a-fA-F_]+)", text)
    if not match:
        return None
    width_text, signed, base, digits = match.groups()
    radix = {"b": 2, "o": 8, "d": 10, "h": 16}[base.lower()]
    value = int(digits.replace("_", ""), radix)
    width = int(width_text) if width_text else 32
    if width == 1:
        return None
    value = value + 1 if value + 1 < 2**width else value - 1
    if radix == 10:
        body = str(value)
    else:
        body = format(value, {2: "b", 8: "o", 16: "x"}[radix])
        if digits.isupper():
            body = body.upper()
        body = body.zfill(len(digits.replace("_", "")))
    return f"{width_text or ''}'{signed}{base}{body}"


def expression_mutations(text, tokens, first, last, comparisons_from):
    """Mutations of the tokens first..last-1 of an expression."""
    mutations = []
    protected = protected_spans(tokens, first, last)
    for index in range(first, last):
        if index in protected:
            continue
        token = tokens[index]
        span = (token.start, token.end)
        simple = {
            "==": ("eq-to-ne", "!="),
            "!=": ("ne-to-eq", "=="),
            "&&": ("and-to-or", "||"),
            "||": ("or-to-and", "&&"),
            "<": ("lt-to-le", "<="),
            ">": ("gt-to-ge", ">="),
            ">=": ("ge-to-gt", ">"),
        }
        if token.text in simple:
            name, new = simple[token.text]
            mutations.append((name, [(span[0], span[1], new)]))
        elif token.text == "<=" and index >= comparisons_from:
            mutations.append(("le-to-lt", [(span[0], span[1], "<")]))
        elif token.text in ("+", "-") and is_binary(tokens, index):
            name, new = ("add-to-sub", "-") if token.text == "+" else ("sub-to-add", "+")
            mutations.append((name, [(span[0], span[1], new)]))
        elif token.text in ("&", "|") and is_binary(tokens, index):
            name, new = ("bitand-to-bitor", "|") if token.text == "&" else ("bitor-to-bitand", "&")
            mutations.append((name, [(span[0], span[1], new)]))
        elif token.text == "!":
            mutations.append(("drop-not", [(span[0], span[1], "")]))
        elif token.text == "~":
            mutations.append(("drop-invert", [(span[0], span[1], "")]))
        elif token.kind == "fill" and token.text in ("'0", "'1"):
            mutations.append(("flip-constant", [(span[0], span[1], "'1" if token.text == "'0" else "'0")]))
        elif token.kind == "based" and re.fullmatch(r"1\s*'[bB][01]", token.text):
            mutations.append(("flip-constant", [(span[0], span[1], token.text[:-1] + ("0" if token.text[-1] == "1" else "1"))]))
        elif token.kind in ("number", "based"):
            bumped = bump_literal(token)
            if bumped is not None:
                mutations.append(("off-by-one", [(span[0], span[1], bumped)]))
    return mutations


def ternary_split(tokens, first, last):
    """Find the top-level ? and its : in tokens first..last-1."""
    depth = 0
    question = None
    nested = 0
    for index in range(first, last):
        text = tokens[index].text
        if text in OPENERS:
            depth += 1
        elif text in CLOSERS:
            depth -= 1
        elif depth == 0 and text == "?":
            if question is None:
                question = index
            else:
                nested += 1
        elif depth == 0 and text == ":" and question is not None:
            if nested:
                nested -= 1
            else:
                return question, index
    return None


def statement_mutations(text, tokens, first):
    """Mutations of a statement that starts at token first, and the target of its assignment."""
    depth = 0
    assign = None
    for index in range(first, len(tokens)):
        token_text = tokens[index].text
        if token_text in OPENERS:
            depth += 1
        elif token_text in CLOSERS:
            depth -= 1
        elif depth == 0 and token_text in ASSIGNMENTS:
            assign = index
            break
    if assign is None or assign == first:
        return None, [], None
    target = text[tokens[first].start:tokens[assign - 1].end]
    last = len(tokens)
    complete = tokens[-1].text == ";" and depth_change(tokens[first:]) == 0
    if complete:
        last -= 1
    mutations = expression_mutations(text, tokens, assign + 1, last, assign + 1)

    # Swap the arms of a whole-line conditional
    if complete:
        split = ternary_split(tokens, assign + 1, last)
        if split:
            question, colon = split
            true_text = text[tokens[question + 1].start:tokens[colon - 1].end]
            false_text = text[tokens[colon + 1].start:tokens[last - 1].end]
            mutations.append(("swap-arms", [
                (tokens[question + 1].start, tokens[colon - 1].end, false_text),
                (tokens[colon + 1].start, tokens[last - 1].end, true_text),
            ]))

    # Keep the old value of a register
    if complete and tokens[assign].text == "<=":
        source = text[tokens[assign + 1].start:tokens[last - 1].end]
        if source != target:
            mutations.append(("hold-value", [(tokens[assign + 1].start, tokens[last - 1].end, target)]))
    return target, mutations, assign + 1


def classify(target, tokens=(), first=0):
    """Class of a line from the name of its target and the value it takes."""
    name = re.sub(r"\[[^\]]*\]", "", target or "").lower()
    if any(part in name for part in CONTROL_PARTS):
        return "control"
    words = [word for word in re.split(r"[^a-z0-9]+", name) if word]
    while words and words[-1] in REGISTER_SUFFIXES:
        words.pop()
    if words and words[-1] in CONTROL_LAST_WORDS:
        return "control"

    # Take a condition, a one-bit constant or a step of one as control
    value = [token for token in tokens[first:] if token.text != ";"]
    depth = 0
    for token in value:
        if token.text in OPENERS:
            depth += 1
        elif token.text in CLOSERS:
            depth -= 1
        elif token.text in LOGIC_OPERATORS and depth <= 1:
            return "control"
    if len(value) == 1 and re.fullmatch(r"1\s*'[bB][01]", value[0].text):
        return "control"
    if len(value) >= 2 and value[-2].text in ("+", "-") and re.fullmatch(r"1|1\s*'[bBdDhH]1", value[-1].text):
        return "control"
    return "data"


def scan_file(unit, path, text):
    """Return the candidate lines of one RTL file."""
    raw_lines = text.splitlines()
    code_lines = strip_comments(raw_lines)
    candidates = []
    stack = []
    pending_procedure = False
    continuing = False
    carried_depth = 0
    in_header = False
    skip_depth = 0
    conditional_stack = []
    function_name = None

    for number, code in enumerate(code_lines, start=1):
        stripped = code.strip()
        if not stripped:
            continue

        # Leave out verification-only regions
        directive = re.match(r"`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", stripped)
        if directive:
            word, name = directive.groups()
            if word in ("ifdef", "ifndef"):
                conditional_stack.append(word == "ifndef" and name == "SYNTHESIS")
            elif word in ("else", "elsif") and conditional_stack:
                conditional_stack[-1] = False
            elif word == "endif" and conditional_stack:
                conditional_stack.pop()
            skip_depth = sum(conditional_stack)
            continue
        if skip_depth:
            continue
        tokens = tokenize(stripped)
        if not tokens:
            continue

        starts_statement = not continuing
        context = stack[-1] if stack else "module"
        procedural = context in ("procedure", "case") or "function" in stack

        # Track the module header, blocks and continuations
        if tokens[0].text == "module":
            in_header = True
        line_depth = carried_depth + depth_change(tokens)
        last_text = tokens[-1].text
        label_only = starts_statement and context == "case" and last_text == ":"
        named_block = len(tokens) >= 3 and tokens[-2].text == ":" and tokens[-3].text in ("begin", "end")
        line_complete = line_depth == 0 and (
            last_text == ";"
            or last_text in COMPLETE_WORDS
            or label_only
            or named_block
            or (last_text == ")" and tokens[0].text in ("if", "else", "end", "for", "always_ff", "always", "case", "unique", "priority", "while", "foreach"))
            or tokens[0].text.startswith("`")
        )

        candidate = None
        if starts_statement and not in_header:
            candidate = examine_line(unit, path, number, stripped, tokens, context, procedural, function_name)
        if candidate:
            candidates.append(candidate)

        for index, token in enumerate(tokens):
            word = token.text
            if word in ("always_comb", "always_ff", "always_latch", "always", "initial", "final"):
                pending_procedure = True
            elif word in ("function", "task"):
                stack.append("function")
                function_name = None
                for later in range(index + 1, len(tokens)):
                    if tokens[later].text == "(" and tokens[later - 1].kind == "word":
                        function_name = tokens[later - 1].text
                        break
            elif word in ("endfunction", "endtask"):
                if "function" in stack:
                    while stack and stack.pop() != "function":
                        pass
                function_name = None
            elif word == "begin":
                top = stack[-1] if stack else "module"
                inside = pending_procedure or top in ("procedure", "case", "function")
                stack.append("procedure" if inside else "generate")
                pending_procedure = False
            elif word == "end":
                if stack and stack[-1] in ("procedure", "generate"):
                    stack.pop()
            elif word in ("case", "casez", "casex"):
                stack.append("case")
            elif word == "endcase":
                if stack and stack[-1] == "case":
                    stack.pop()
            elif word == ";" and pending_procedure and line_depth == 0:
                pending_procedure = False

        if in_header and line_depth == 0 and last_text == ";" and any(t.text == ")" for t in tokens):
            in_header = False
        carried_depth = line_depth
        continuing = not line_complete
        if line_complete:
            carried_depth = 0
    return candidates


def examine_line(unit, path, number, text, tokens, context, procedural, function_name):
    first = tokens[0].text
    if first.startswith("`") or first in ("always_comb", "always_ff", "always_latch", "always", "initial", "final",
                                          "for", "foreach", "while", "repeat", "module", "endmodule", "function",
                                          "task", "generate", "endgenerate") or tokens[0].text == ".":
        return None
    if is_declaration(tokens, 0):
        return None
    mutations = []
    kind = None
    position = 0

    # Step over closing words and else
    while position < len(tokens) and tokens[position].text in ("end", "else"):
        position += 1
    if position >= len(tokens):
        return None
    head = tokens[position].text

    if not procedural:
        if head != "assign":
            return None
        target, mutations, value = statement_mutations(text, tokens, position + 1)
        if target is None:
            return None
        kind = classify(target, tokens, value)
    elif head == "if":
        if position + 1 >= len(tokens) or tokens[position + 1].text != "(":
            return None
        close = match_close(tokens, position + 1)
        if close is None:
            return None
        condition = text[tokens[position + 2].start:tokens[close - 1].end]
        if condition.replace(" ", "") == "!rst_ni":
            return None
        mutations = expression_mutations(text, tokens, position + 2, close, position + 2)
        mutations.append(("negate-if", [(tokens[position + 2].start, tokens[close - 1].end, f"!({condition})")]))
        if close + 1 < len(tokens) and tokens[close + 1].text != "begin":
            _, more, _ = statement_mutations(text, tokens, close + 1)
            mutations += more
        kind = "control"
    elif head in ("unique", "unique0", "priority", "case", "casez", "casex"):
        open_index = next((i for i in range(position, len(tokens)) if tokens[i].text == "("), None)
        close = match_close(tokens, open_index) if open_index is not None else None
        if close is None:
            return None
        mutations = expression_mutations(text, tokens, open_index + 1, close, open_index + 1)
        kind = "control"
    elif head == "return":
        last = len(tokens) - 1 if tokens[-1].text == ";" else len(tokens)
        mutations = expression_mutations(text, tokens, position + 1, last, position + 1)
        split = ternary_split(tokens, position + 1, last)
        if split and tokens[-1].text == ";":
            question, colon = split
            true_text = text[tokens[question + 1].start:tokens[colon - 1].end]
            false_text = text[tokens[colon + 1].start:tokens[last - 1].end]
            mutations.append(("swap-arms", [
                (tokens[question + 1].start, tokens[colon - 1].end, false_text),
                (tokens[colon + 1].start, tokens[last - 1].end, true_text),
            ]))
        kind = classify(function_name, tokens, position + 1)
    else:
        # Step over a case label
        if context == "case":
            depth = 0
            for index in range(position, len(tokens)):
                token_text = tokens[index].text
                if token_text in OPENERS:
                    depth += 1
                elif token_text in CLOSERS:
                    depth -= 1
                elif depth == 0 and token_text in ASSIGNMENTS:
                    break
                elif depth == 0 and token_text == ":":
                    position = index + 1
                    break
            if position >= len(tokens) or tokens[position].text == "begin":
                return None
        if is_declaration(tokens, position):
            return None
        target, mutations, value = statement_mutations(text, tokens, position)
        if target is None:
            return None
        kind = classify(target, tokens, value)

    # Keep each distinct new line once
    seen = set()
    unique = []
    for name, changes in mutations:
        new = replace(text, changes)
        if new != text and new not in seen:
            seen.add(new)
            unique.append((name, new))
    if not unique:
        return None
    return Candidate(unit=unit, file=path, line=number, kind=kind, text=text, mutations=unique)


def git(*arguments):
    result = subprocess.run(["git", "-C", str(ROOT), *arguments], capture_output=True, text=True)
    if result.returncode != 0:
        raise DrawError(f"git {' '.join(arguments)}: {result.stderr.strip()}")
    return result.stdout


def collect(commit):
    """Return the candidates of every unit at a commit."""
    names = git("ls-tree", "-r", "--name-only", commit, "--", UNITS_DIR).split()
    candidates = []
    for name in sorted(names):
        parts = name.split("/")
        if len(parts) != 4 or not name.endswith(".sv") or name.endswith("_pkg.sv"):
            continue
        text = git("show", f"{commit}:{name}")
        try:
            found = scan_file(parts[2], name, text)
        except DrawError as error:
            raise DrawError(f"{name}: {error}") from error

        # Keep only lines whose text is unique in the file, so a moved row can be found again
        stripped = [line.strip() for line in text.splitlines()]
        candidates += [c for c in found if stripped.count(c.text) == 1]
    return candidates


def largest_remainder(total, weights, floors=None, caps=None):
    """Split total in proportion to weights, within floors and caps."""
    keys = list(weights)
    floors = floors or {key: 0 for key in keys}
    caps = caps or {key: total for key in keys}
    shares = {key: min(floors[key], caps[key]) for key in keys}
    remaining = total - sum(shares.values())
    if remaining < 0:
        raise DrawError("the floors exceed the total")
    weight_sum = sum(weights[key] for key in keys)
    if weight_sum == 0:
        raise DrawError("no candidates to share out")
    while remaining > 0:
        # Give the next unit to the key furthest below its proportional share
        open_keys = [key for key in keys if shares[key] < caps[key]]
        if not open_keys:
            raise DrawError(f"only {total - remaining} candidates are left, {total} wanted")
        best = max(open_keys, key=lambda key: (total * weights[key] / weight_sum - shares[key], weights[key], key))
        shares[best] += 1
        remaining -= 1
    return shares


def quotas(candidates, count, only_kind=None):
    """Split count over units and classes."""
    units = sorted({c.unit for c in candidates})
    by_kind = {
        unit: {kind: sum(1 for c in candidates if c.unit == unit and c.kind == kind) for kind in ("control", "data")}
        for unit in units
    }
    if only_kind:
        weights = {unit: by_kind[unit][only_kind] for unit in units}
        floors = {unit: 1 if count >= len(units) and weights[unit] else 0 for unit in units}
        shares = largest_remainder(count, weights, floors, weights)
        return {(unit, only_kind): shares[unit] for unit in units}

    # Share the rows out over the units, at least one each where there are enough
    weights = {unit: sum(by_kind[unit].values()) for unit in units}
    floors = {unit: 1 if count >= len(units) else 0 for unit in units}
    unit_shares = largest_remainder(count, weights, floors, weights)

    # Split each unit's share into control and data, half each overall
    control_total = (count + 1) // 2
    ideal = {
        unit: unit_shares[unit] * by_kind[unit]["control"] / max(1, weights[unit]) for unit in units
    }
    low = {unit: max(0, unit_shares[unit] - by_kind[unit]["data"]) for unit in units}
    high = {unit: min(unit_shares[unit], by_kind[unit]["control"]) for unit in units}
    control = {unit: min(high[unit], max(low[unit], int(ideal[unit]))) for unit in units}
    while sum(control.values()) != control_total:
        if sum(control.values()) < control_total:
            open_units = [unit for unit in units if control[unit] < high[unit]]
            if not open_units:
                raise DrawError("too few control lines for half the rows")
            best = max(open_units, key=lambda unit: (ideal[unit] - control[unit], unit))
            control[best] += 1
        else:
            open_units = [unit for unit in units if control[unit] > low[unit]]
            if not open_units:
                raise DrawError("too few data lines for half the rows")
            best = max(open_units, key=lambda unit: (control[unit] - ideal[unit], unit))
            control[best] -= 1
    result = {}
    for unit in units:
        result[(unit, "control")] = control[unit]
        result[(unit, "data")] = unit_shares[unit] - control[unit]
    return result


def shuffled(candidates):
    """Order the candidates with shuf and the committed random source."""
    if not RANDOM_SOURCE.is_file():
        raise DrawError(f"random source {RANDOM_SOURCE.name} not found")
    listing = "".join(f"{c.file}:{c.line}\n" for c in candidates)
    result = subprocess.run(
        ["shuf", f"--random-source={RANDOM_SOURCE}"], input=listing, capture_output=True, text=True
    )
    if result.returncode != 0:
        raise DrawError(f"shuf: {result.stderr.strip()}")
    by_place = {f"{c.file}:{c.line}": c for c in candidates}
    order = result.stdout.split()
    if sorted(order) != sorted(by_place):
        raise DrawError("shuf returned a different set of lines")
    return [by_place[place] for place in order]


def pick_mutation(candidate):
    """Pick the operator, then its site, from a hash of the random source and the line."""
    digest = hashlib.sha256(RANDOM_SOURCE.read_bytes() + f"\n{candidate.file}\n{candidate.text}".encode()).digest()
    operators = [name for name in OPERATOR_NAMES if any(m[0] == name for m in candidate.mutations)]
    operator = operators[int.from_bytes(digest[:8], "big") % len(operators)]
    sites = [new for name, new in candidate.mutations if name == operator]
    return operator, sites[int.from_bytes(digest[8:16], "big") % len(sites)]


def draw(commit, count, taken, only_unit=None, only_kind=None):
    candidates = [c for c in collect(commit) if c.key not in taken]
    if only_unit:
        candidates = [c for c in candidates if c.unit == only_unit]
        if not candidates:
            raise DrawError(f"no free candidate line in unit {only_unit}")
    shares = quotas(candidates, count, only_kind)
    picked = []
    for candidate in shuffled(candidates):
        slot = (candidate.unit, candidate.kind)
        if shares.get(slot, 0) > 0:
            shares[slot] -= 1
            picked.append(candidate)
    if len(picked) != count:
        raise DrawError(f"drew {len(picked)} lines, {count} wanted")

    # List the rows by unit, file and line
    picked.sort(key=lambda c: (c.unit, c.file, c.line))
    return picked


def default_test(unit):
    test_list = ROOT / "dv" / "unit" / unit / "tests.list"
    if test_list.is_file():
        for raw in test_list.read_text().splitlines():
            fields = raw.split("#", 1)[0].split()
            if fields and fields[0] != "-f":
                return fields[0]
    return "none"


def rows_caption(draws):
    parts = [f"{rows.split(' (')[0]} from commit {commit[:12]}" for rows, commit in draws]
    return "Mutants, " + ", ".join(parts)


def new_document(rows, draws):
    operator_lines = format_table("Operators", ["Operator", "Change"], [[name, text] for name, text in OPERATORS], [16, 84])
    text = TEMPLATE.format(
        operators="\n".join(operator_lines),
        draws="\n".join(format_table("Draws", DRAW_COLUMNS, draws, [30, 70])),
        rows="\n".join(format_table(rows_caption(draws), ROW_COLUMNS, [row_cells(r) for r in rows], ROW_WIDTHS)),
    )
    return text


def append_rows(document, rows, draw_record):
    lines = list(document.lines)
    draws = document.draws + [draw_record]

    # Insert the new rows after the last row and the draw after the last draw
    rows_start, rows_end = section_span(lines, ROWS_TITLE)
    last_row_line = max(max(cells) for cells in document.row_lines.values())
    added = format_table("", ROW_COLUMNS, [row_cells(r) for r in rows])[3 + len(ROW_COLUMNS):]
    lines[last_row_line + 1:last_row_line + 1] = added
    for index in range(rows_start, rows_end):
        if lines[index].startswith(".. list-table::"):
            lines[index] = f".. list-table:: {rows_caption(draws)}"
            break
    draws_start, draws_end = section_span(lines, DRAWS_TITLE)
    last_draw_line = max(i for i in range(draws_start, draws_end) if lines[i].startswith("   "))
    lines[last_draw_line + 1:last_draw_line + 1] = [f"   * - {draw_record[0]}", f"     - {draw_record[1]}"]
    return "\n".join(lines) + "\n"


def make_rows(picked, first_number):
    rows = []
    for offset, candidate in enumerate(picked):
        operator, new = pick_mutation(candidate)
        rows.append(Row(
            ident=f"M{first_number + offset:02d}",
            unit=candidate.unit,
            file=candidate.file,
            line=candidate.line,
            kind=candidate.kind,
            operator=operator,
            old=candidate.text,
            new=new,
            test=default_test(candidate.unit),
            result="",
        ))
    return rows


def show(rows):
    for row in rows:
        print(f"{row.ident} {row.unit} {row.file}:{row.line} {row.kind} {row.operator}")
        print(f"    old: {row.old}")
        print(f"    new: {row.new}")


def summary(commit):
    candidates = collect(commit)
    print(f"Candidate lines at {commit[:12]}:")
    for unit in sorted({c.unit for c in candidates}):
        control = sum(1 for c in candidates if c.unit == unit and c.kind == "control")
        data = sum(1 for c in candidates if c.unit == unit and c.kind == "data")
        print(f"  {unit:22s} {control:4d} control {data:4d} data")
    print(f"  {'all':22s} {sum(c.kind == 'control' for c in candidates):4d} control "
          f"{sum(c.kind == 'data' for c in candidates):4d} data")


def check(document):
    """Redraw every recorded draw and compare it with the table."""
    by_ident = {row.ident: row for row in document.rows}
    removed = {ident for ident, *_ in document.removed}
    earlier = [(int(row.ident[1:]), row.file, row.old) for row in document.rows]
    earlier += [(int(ident[1:]), file, old) for ident, file, old, _, _ in document.removed]
    failures = 0
    for rows_text, commit in document.draws:
        match = re.fullmatch(r"M(\d+)(?: to M(\d+))?(?: \(([\w, ]+)\))?", rows_text)
        if not match:
            raise DrawError(f"cannot read the draw '{rows_text}'")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        qualifiers = [q.strip() for q in (match.group(3) or "").split(",") if q.strip()]
        kind = next((q for q in qualifiers if q in ("control", "data")), None)
        unit = next((q for q in qualifiers if q not in ("control", "data")), None)

        # Redraw with the rows that stood before this draw taken out
        taken = {(file, old) for number, file, old in earlier if number < first}
        print(f"Redrawing M{first:02d} to M{last:02d} from {commit[:12]}")
        for row in make_rows(draw(commit, last - first + 1, taken, unit, kind), first):
            recorded = by_ident.get(row.ident)
            if recorded is None:
                if row.ident in removed:
                    print(f"  {row.ident} removed from the table")
                    continue
                print(f"  {row.ident} missing from the table")
                failures += 1
                continue
            same = (recorded.file, recorded.line, recorded.old, recorded.new, recorded.operator, recorded.kind) == (
                row.file, row.line, row.old, row.new, row.operator, row.kind)
            print(f"  {row.ident} {'matches' if same else 'DIFFERS'}")
            failures += 0 if same else 1
    return failures


def remove_row(document, ident, reason, commit):
    """Move a row whose line is gone or whose change does not build to the removed rows."""
    rows = {row.ident: row for row in document.rows}
    if ident not in rows:
        raise DrawError(f"{ident} is not a row of the table")
    if ident in document.waivers or ident in document.proofs:
        raise DrawError(f"{ident} is waived or proved; take that entry out first")
    row = rows[ident]
    if reason == "line gone":
        try:
            text = git("show", f"{commit}:{row.file}")
        except DrawError:
            text = ""
        if sum(1 for line in text.splitlines() if line.strip() == row.old) == 1:
            raise DrawError(f"the line of {ident} still stands in {row.file} at {commit[:12]}")
    lines = list(document.lines)

    # Cut the row out of the rows table
    start = document.row_lines[ident][0]
    end = start + 1
    while end < len(lines) and lines[end].startswith("     "):
        end += 1
    del lines[start:end]

    # Add it to the removed rows, starting their table if there is none
    record = [ident, literal(row.file), literal(row.old), literal(row.new), f"{reason} at commit {commit[:12]}"]
    removed_start, removed_end = section_span(lines, REMOVED_TITLE)
    if document.removed:
        last = max(i for i in range(removed_start, removed_end) if lines[i].startswith("   "))
        lines[last + 1:last + 1] = format_table("", REMOVED_COLUMNS, [record])[3 + len(REMOVED_COLUMNS):]
    else:
        table_lines = format_table("Removed rows", REMOVED_COLUMNS, [record], [6, 24, 28, 28, 14])
        lines[removed_start:removed_end] = [""] + table_lines + [""]
    return "\n".join(lines).rstrip("\n") + "\n"


def main():
    parser = argparse.ArgumentParser(description="Draw mutant lines from the units' RTL.")
    parser.add_argument("--commit", default="HEAD", help="commit to draw from")
    parser.add_argument("--add", type=int, metavar="N", help="append N new rows to the table")
    parser.add_argument("--unit", help="draw only from this unit")
    parser.add_argument("--kind", choices=["control", "data"], help="draw only lines of this class")
    parser.add_argument("--check", action="store_true", help="redraw the recorded draws and compare")
    parser.add_argument("--remove", metavar="ID", help="move a row to the removed rows")
    parser.add_argument("--reason", choices=["line gone", "no build"], help="why the row leaves the table")
    args = parser.parse_args()

    try:
        commit = git("rev-parse", "--verify", f"{args.commit}^{{commit}}").strip()
        if args.check:
            failures = check(read_document())
            print("All rows match their draw" if not failures else f"{failures} rows do not match their draw")
            return 1 if failures else 0
        if args.remove:
            if not args.reason:
                raise DrawError("--remove needs --reason")
            document = read_document()
            DOCUMENT.write_text(remove_row(document, args.remove, args.reason, commit))
            written = read_document()
            if [r for r in document.rows if r.ident != args.remove] != written.rows:
                raise DrawError("the other rows changed while removing")
            print(f"Moved {args.remove} to the removed rows ({args.reason})")
            return 0

        # Show the candidates and the draw, or append it
        summary(commit)
        if DOCUMENT.is_file():
            document = read_document()
            taken = {(row.file, row.old) for row in document.rows}
            taken |= {(file, old) for _, file, old, _, _ in document.removed}
            numbers = [int(row.ident[1:]) for row in document.rows] + [int(r[0][1:]) for r in document.removed]
            next_number = max(numbers) + 1
        else:
            document = None
            taken = set()
            next_number = 1
        count = args.add if args.add is not None else (FIRST_DRAW if document is None else 1)
        if count < 1:
            raise DrawError("--add needs a positive number")
        rows = make_rows(draw(commit, count, taken, args.unit, args.kind), next_number)
        print(f"Draw of {count} rows from {commit[:12]}:")
        show(rows)
        if args.add is None:
            print("Nothing written; give --add N to append the rows")
            return 0
        label = f"M{next_number:02d}" if count == 1 else f"M{next_number:02d} to M{next_number + count - 1:02d}"
        qualifiers = [q for q in (args.unit, args.kind) if q]
        if qualifiers:
            label += f" ({', '.join(qualifiers)})"
        if document is None:
            DOCUMENT.write_text(new_document(rows, [[label, commit]]))
        else:
            DOCUMENT.write_text(append_rows(document, rows, [label, commit]))

        # Read the table back to be sure that the old rows stand as they were
        written = read_document()
        if document is not None and written.rows[:len(document.rows)] != document.rows:
            raise DrawError("the earlier rows changed while writing")
        print(f"Appended {count} rows to {DOCUMENT.relative_to(ROOT)}")
        return 0
    except (DrawError, TableError) as error:
        print(f"draw: {error}")
        return 1


TEMPLATE = """\
Mutation check
==============

The mutation check measures whether the tests notice a fault in the RTL. Each
row of the table below is a deliberate test bug: one line of a unit's RTL with
one small change. The change is applied to a copy of the repository, never to
the design itself, and the row's test is run on that copy. A row is killed when
its test fails, an assertion fires or the testbench's cycle watchdog stops the
run. A row survives when its test still passes.

Running the check
-----------------

Run ``make mutants``. It first runs every unit's own tests on an unchanged
copy. The rows of a unit whose own tests do not all pass yet are skipped, so a
unit's rows join the check in the change where its tests first pass. Every
other row is then copied to ``build/mutants/<ID>``, changed and run, up to
``JOBS`` at a time, and one line is printed per row as it finishes.

=================  ==========================================================
Result             Meaning
=================  ==========================================================
killed             The test failed on the mutant
survived           The test passed on the mutant
equivalent         The test passed, and the row's committed proof passed
waived             The test passed, and the row is waived below
no build           The mutant did not compile, so the row must be replaced
time-out           The run hit its wall-clock limit, which is no kill
line gone          The old text is no longer in the file
not run            The test fails on the unchanged design or is in no list
skipped            The unit's own tests do not all pass yet
=================  ==========================================================

A test fails when it reports a line that begins with ``FAIL``, when an
assertion fires, when the simulator exits with an error at run time, or when
the testbench's cycle watchdog stops it. Each mutant run is limited to 300
seconds of wall-clock time. The target fails when a row of a joined unit
survives, and when a row cannot be decided (no build, time-out, line gone or
not run). A run of ``python3 dv/mutants/run.py --record`` also writes each
result into the Result column of this document, and you can name rows to run
only those.

Where a row has moved, the check finds the one line in the same file that
holds the old text. A row whose line is gone or whose change does not build is
moved to the removed rows with ``draw.py --remove ID --reason``, and a new row
is drawn for it with ``--unit`` and ``--kind``. A row that survives gets a new test, or a proof that
the mutant is equivalent, kept as a script and listed under the equivalent
rows. At most two rows may be waived, each with its reason.

Drawing rows
------------

``dv/mutants/draw.py`` takes the candidate lines from the units' RTL at a
commit. A candidate is an executable line of ``rtl/units/<unit>/*.sv``:
an assignment, the first line of a statement that spans several lines, an
``if`` or ``case`` condition, or a ``return``. Package files, comments,
declarations, port lists, instance connections, assertion macros, regions of
``ifndef SYNTHESIS``, the heads of ``always`` blocks and loops, and the reset
test of each flop are left out, and so is a line whose text appears more than
once in its file, because the check could not find it again after an edit. A
line is control when it is a condition, when the name of its target holds a
word such as valid, ready, state, count, enable, busy or error, or when it
assigns a comparison, a one-bit constant or a step of one. Every other line is
data.

The rows are shared out over the units in proportion to their candidate lines,
with at least one row a unit, and half of them are control lines. ``shuf``
orders the candidates with the committed random source
``dv/mutants/random_source.bin``, and the first lines that fit the shares are
taken. Each line's operator, and its site where it applies more than once, is
picked from a hash of the random source and the line, so the draw gives the
same rows whenever it is run on the same commit. Run ``draw.py`` alone to see
the candidates and the next draw, ``draw.py --add N`` to append N rows, and
``draw.py --check`` to redraw every recorded draw and compare it with the
table. Existing rows are never rewritten.

{operators}

Draws
-----

{draws}

Rows
----

Every row below is a deliberate test bug. It is applied only to a copy of the
repository while the check runs, and none of them is in the design.

{rows}

Waived rows
-----------

No row is waived.

Equivalent rows
---------------

Each proof is a committed command that ``make mutants`` runs when its row
survives. ``dv/mutants/prove.py`` applies the row to a copy of its file and
compares the two designs with eqy at the ports of the named module, after
flattening and constant propagation. It passes only when eqy proves every
partition equivalent.

No row has been proved equivalent.

Removed rows
------------

No row has been removed.
"""


if __name__ == "__main__":
    sys.exit(main())
