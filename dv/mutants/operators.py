"""Fault operators for the mutant table, tried in this order on a drawn line."""

import re

# name, pattern, replacement; the first operator whose pattern occurs in the line
# is applied to its first occurrence.
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<>=!]) < (?!=)", " <= "),
    ("gt-to-ge", r"(?<![<>=!-]) > (?!=)", " >= "),
    ("plus-one-to-two", r"\+ 1\b(?!')", "+ 2"),
    ("minus-one-to-two", r"- 1\b(?!')", "- 2"),
    ("true-to-false", r"1'b1", "1'b0"),
    ("false-to-true", r"1'b0", "1'b1"),
    ("drop-not", r"!(?!=)", ""),
    ("drop-invert", r"~", ""),
    ("bit-and-to-or", r"(?<![&|]) & (?![&=])", " | "),
    ("bit-or-to-and", r"(?<![&|]) \| (?![|=])", " & "),
    ("stuck-at-zero", r"(<=|=) ([^;]+);", r"\1 '0;"),
]

SKIP = re.compile(r"^\s*(//|import|module|endmodule|input|output|parameter|localparam|typedef|`|logic\b|genvar)")


def applicable(line):
    """The first operator that changes the line, or None."""
    if SKIP.match(line) or not line.strip():
        return None
    code = line.split("//", 1)[0]
    for name, pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            new_code = code[: match.start()] + match.expand(replacement) + code[match.end():]
            if new_code != code:
                return name, line.replace(code, new_code, 1)
    return None
