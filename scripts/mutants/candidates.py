#!/usr/bin/env python3
"""List the lines of RTL files that an operator applies to.

Output: one line per candidate, 'control|data<TAB>file<TAB>line'. Only
statements inside modules are taken: no declarations, comments, ports,
assertions, resets, loop headers or includes. A line whose text is not unique
in its file is left out, because its row could not be found again once lines
move. So is a line that only feeds assertions: it assigns a signal that is
read by assertion or cover statements and by nothing else in the logic, or it
belongs to a function that only assertions call.
A line inside the reset branch of an always_ff loads a reset value, which is
control state, so it is classed as control whatever it names.
"""
import os
import re
import subprocess
import sys

from operators import is_control, mutate

SKIP = re.compile(
    r"^\s*(//|`|import|module|endmodule|input|output|parameter|localparam|"
    r"logic|typedef|genvar|function|endfunction|package|endpackage|\)|\.)")
CHECK = re.compile(
    r"VY_ASSERT|VY_COVER|assert|cover|\|->|\|=>|\$past|\$stable|"
    r"\$isunknown|rst_n|posedge|^\s*for\s*\(")
CHECK_START = re.compile(r"`VY_ASSERT|`VY_COVER|\b(assert|assume|cover)\b")
IDENT = re.compile(r"(?<![\w'$`.])[A-Za-z_]\w*")
KEYWORDS = {
    "assign", "begin", "end", "else", "if", "case", "unique", "priority", "endcase",
    "default", "for", "int", "unsigned", "logic", "always_ff", "always_comb", "or",
    "negedge", "posedge", "inside", "return", "automatic", "genvar"}
LEADING = re.compile(r"^\s*(?:end\b\s*|else\b\s*|begin\b\s*|assign\b\s*)*")
DECLARED = re.compile(
    r"^\s*(import|module|input|output|parameter|localparam|logic|typedef|genvar|function|"
    r"package)\b")
DECLARATION = re.compile(r"^\s*[A-Za-z_]\w*(\s*\[[^\]]*\])*\s+[A-Za-z_]\w*(\s*,\s*[A-Za-z_]\w*)*\s*;")
RESET_BRANCH = re.compile(r"^\s*if\s*\(\s*!\s*rst\w*\s*\)\s*(begin\b)?")
TARGET = re.compile(r"^([A-Za-z_]\w*)((?:\s*\[[^\]]*\]|\.\w+)*)\s*(<=|=)(?!=)(.*)$")


def code_of(text):
    return text.split("//", 1)[0]


def check_lines(lines):
    """Indices of lines that belong to assertion or cover code."""
    marked = set()
    guarded = False
    depth = 0
    for i, text in enumerate(lines):
        if text.startswith("`ifdef VY_ASSERTIONS_ON"):
            guarded = True
        elif guarded and text.startswith("`endif"):
            guarded = False
            marked.add(i)
            continue
        code = code_of(text)
        if guarded:
            marked.add(i)
            continue
        if depth == 0 and CHECK_START.search(code):
            depth = max(code.count("(") - code.count(")"), 0)
            marked.add(i)
            continue
        if depth > 0:
            marked.add(i)
            depth = max(depth + code.count("(") - code.count(")"), 0)
    return marked


def reset_lines(lines):
    """Indices of lines inside the reset branch of an always_ff."""
    marked = set()
    depth = 0
    single = False
    for i, text in enumerate(lines):
        code = code_of(text)
        if depth == 0 and not single:
            match = RESET_BRANCH.match(code)
            if match:
                # A branch without begin holds one statement up to its semicolon.
                if match.group(1):
                    depth = 1
                else:
                    single = True
                    rest = code[match.end():]
                    if rest.strip():
                        marked.add(i)
                        single = ";" not in rest
            continue
        if single:
            marked.add(i)
            single = ";" not in code
            continue
        # The branch closes at the 'end' that takes the depth to zero, even
        # when an 'else begin' follows on the same line.
        for word in re.findall(r"\b(begin|end)\b", code):
            depth += 1 if word == "begin" else -1
            if depth == 0:
                break
        if depth > 0:
            marked.add(i)
    return marked


def check_functions(lines, checks):
    """Indices of the body lines of functions that only assertions call.
    Package functions are left alone, because other files call them."""
    bodies = {}
    name = None
    in_module = False
    for i, text in enumerate(lines):
        code = code_of(text)
        if re.match(r"^\s*module\b", code):
            in_module = True
        elif re.match(r"^\s*endmodule\b", code):
            in_module = False
        match = re.match(r"^\s*function\b.*?(\w+)\s*\(", code)
        if match and in_module:
            name = match.group(1)
            bodies[name] = [i]
        elif name is not None:
            bodies[name].append(i)
            if re.match(r"^\s*endfunction\b", code):
                name = None
    marked = set()
    changed = True
    while changed:
        changed = False
        for function, body in bodies.items():
            if body[0] in marked:
                continue
            called = re.compile(r"\b" + function + r"\s*\(")
            users = [i for i, text in enumerate(lines)
                     if i not in body and i not in checks and i not in marked
                     and called.search(code_of(text))]
            if not users:
                marked |= set(body)
                changed = True
    return marked


def strip_condition(code):
    """Split a leading 'if (...)' off a statement: (condition, rest)."""
    rest = LEADING.sub("", code)
    match = re.match(r"^(?:if|else\s+if)\s*\(", rest)
    if not match:
        return "", rest
    depth = 0
    for j in range(match.end() - 1, len(rest)):
        depth += {"(": 1, ")": -1}.get(rest[j], 0)
        if depth == 0:
            return rest[:j + 1], LEADING.sub("", rest[j + 1:])
    return rest, ""


def statements(lines, checks):
    """Per line: (target, names read). Continuation lines take their statement's target."""
    result = []
    target = None
    open_statement = False
    for i, text in enumerate(lines):
        code = code_of(text).strip()
        if (i in checks or not code or code.startswith("`") or DECLARED.match(text)
                or DECLARATION.match(code)):
            result.append((None, set()))
            open_statement = False
            continue
        if not open_statement:
            condition, rest = strip_condition(code)
            match = TARGET.match(rest)
            if match:
                target = match.group(1)
                reads = set(IDENT.findall(condition + match.group(2) + match.group(4)))
            else:
                target = None
                reads = set(IDENT.findall(code))
        else:
            reads = set(IDENT.findall(code))
        result.append((target, reads - KEYWORDS))
        open_statement = not (code.endswith(";") or re.search(r"\b(begin|end)\b", code)
                              or code.endswith(")") and target is None)
        if not open_statement:
            target = None
    return result


def assertion_only(lines):
    """Signals read only by assertions, by each other or by themselves."""
    checks = check_lines(lines)
    parsed = statements(lines, checks)
    outputs = set()
    for text in lines:
        match = re.match(r"^\s*output\b.*?(\w+)\s*,?\s*(//.*)?$", text)
        if match:
            outputs.add(match.group(1))
    checked = set()
    for i in checks:
        checked |= set(IDENT.findall(code_of(lines[i])))
    only = {t for t, _ in parsed if t} - outputs
    changed = True
    while changed:
        changed = False
        for target, reads in parsed:
            if target in only:
                continue
            real = reads & only
            if real:
                only -= real
                changed = True
    # Keep those that reach an assertion, directly or through each other.
    feeds = only & checked
    changed = True
    while changed:
        changed = False
        for target, reads in parsed:
            if target in feeds:
                new = (reads & only) - feeds
                if new:
                    feeds |= new
                    changed = True
    return feeds, parsed


HUNK = re.compile(r"^@@ -\d+(?:,\d+)? \+(\d+)(?:,(\d+))? @@")


def changed_lines(path, since):
    """Line numbers of path that differ from its text at git revision since."""
    diff = subprocess.run(["git", "diff", "-U0", since, "--", path], check=True,
                          capture_output=True, text=True).stdout
    numbers = set()
    for text in diff.splitlines():
        match = HUNK.match(text)
        if match:
            start = int(match.group(1))
            count = int(match.group(2)) if match.group(2) is not None else 1
            numbers.update(range(start, start + count))
    return numbers


def main(files):
    # With MUTANT_SINCE set to a revision, only lines added or changed since
    # that revision are candidates, so a draw can aim at one change.
    since = os.environ.get("MUTANT_SINCE")
    for path in files:
        with open(path) as handle:
            lines = handle.read().splitlines()
        wanted = changed_lines(path, since) if since else None
        only, parsed = assertion_only(lines)
        checks = check_lines(lines)
        checks |= check_functions(lines, checks)
        resets = reset_lines(lines)
        counts = {}
        for text in lines:
            counts[text.strip()] = counts.get(text.strip(), 0) + 1
        checks_only = False
        for number, text in enumerate(lines, start=1):
            # Assertion-only code is not built, so it takes no mutant.
            if text.startswith("`ifdef VY_ASSERTIONS_ON"):
                checks_only = True
            elif checks_only and text.startswith("`endif"):
                checks_only = False
            if checks_only or number - 1 in checks or SKIP.match(text) or CHECK.search(text):
                continue
            if wanted is not None and number not in wanted:
                continue
            if not text.strip() or mutate(text) is None:
                continue
            if counts[text.strip()] > 1 or parsed[number - 1][0] in only:
                continue
            if number - 1 in resets or is_control(code_of(text)):
                kind = "control"
            else:
                kind = "data"
            print(f"{kind}\t{path}\t{number}")


if __name__ == "__main__":
    main(sys.argv[1:])
