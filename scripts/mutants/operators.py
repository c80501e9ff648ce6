"""Fixed list of one-line mutation operators, tried in this order."""
import re

# (name, pattern, replacement); the first match on the line is replaced once
OPERATORS = [
    ("eq-to-ne", re.compile(r"(?<![=!<>])==(?!=)"), "!="),
    ("ne-to-eq", re.compile(r"!=(?!=)"), "=="),
    ("and-to-or", re.compile(r"&&"), "||"),
    ("or-to-and", re.compile(r"\|\|"), "&&"),
    ("ge-to-gt", re.compile(r"(?<![<>=!])>=(?!=)"), ">"),
    ("gt-to-ge", re.compile(r"(?<![<>=!-])>(?![>=])"), ">="),
    ("lt-to-le", re.compile(r"(?<![<>=!])<(?![<=])"), "<="),
    ("add-to-sub", re.compile(r"(?<=\S) \+ (?=\S)"), " - "),
    ("sub-to-add", re.compile(r"(?<=\S) - (?=\S)"), " + "),
    ("not-dropped", re.compile(r"!(?=[A-Za-z_(])"), ""),
    ("invert-dropped", re.compile(r"~(?=[A-Za-z_(])"), ""),
    ("one-to-zero", re.compile(r"1'b1"), "1'b0"),
    ("zero-to-one", re.compile(r"1'b0"), "1'b1"),
    ("ones-to-zeros", re.compile(r"'1\b"), "'0"),
    ("zeros-to-ones", re.compile(r"'0\b"), "'1"),
    ("bitand-to-bitor", re.compile(r"(?<![&])&(?![&])"), "|"),
    ("xor-to-and", re.compile(r"\^"), "&"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|else|case|unique|valid|ready|first|last|state|phase|pending|enable|"
    r"req|ack|lock|count|done|bank|full|empty|push|pop|we|en)\w*\b")

# The same words as one part of a longer name (o_valid_q, read_bank_q, rd_en),
# and the parts that name tags, selects, addresses, slots, word and table
# indices and flags
CONTROL_PARTS = re.compile(
    r"(?<![A-Za-z0-9])(valid|ready|first|last|state|phase|pending|enable|req|ack|lock|"
    r"count|done|bank|full|empty|push|pop|we|en|tag|ctl|wr|rd|sel|idx|index|addr|ptr|"
    r"slot|word|bin|flag|flags|live|seen|flush|cancel|age)\d*(?![A-Za-z0-9])")

# A row index: a name that ends in row, but not the row field of a record
ROW_INDEX = re.compile(r"(?<![.\w])(?:\w*_)?row\d*(?:_[qdio])?\b")

# A statement that loads a single-bit constant sets or clears a flag
FLAG_LOAD = re.compile(r"(?<![=!<>])<?=\s*1'b[01]\s*;")


def is_control(code):
    """True when a line names control state: a condition, a handshake, a flag,
    a tag, a count or a row index."""
    return bool(CONTROL_WORDS.search(code) or CONTROL_PARTS.search(code)
                or ROW_INDEX.search(code) or FLAG_LOAD.search(code))


def mutate(text):
    """Return (operator name, new text) or None when nothing applies."""
    code = text.split("//", 1)[0]
    for name, pattern, replacement in OPERATORS:
        match = pattern.search(code)
        if match:
            return name, text[:match.start()] + replacement + text[match.end():]
    return None
