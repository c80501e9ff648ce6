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


def mutate(text):
    """Return (operator name, new text) or None when nothing applies."""
    code = text.split("//", 1)[0]
    for name, pattern, replacement in OPERATORS:
        match = pattern.search(code)
        if match:
            return name, text[:match.start()] + replacement + text[match.end():]
    return None
