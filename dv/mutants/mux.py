#!/usr/bin/env python3
# ============================================================================
# mux.py : write the mutant copy of the RTL with run-time selects
# ============================================================================
"""Usage: mux.py TABLE COPY

Every runnable row of TABLE is written into one copy of rtl/ under COPY,
where jl2_mutant_pkg::select chooses between its new and old text. Prints
one line per row and writes COPY/rows.tsv (id, state, file:line, form).
Exit 1 when a row cannot be placed or its arms differ in signedness.
"""
import os
import re
import shutil
import sys

SELECT = "jl2_mutant_pkg::select"
PRIMARY = re.compile(r"[~!]?\s*`?[\w$']+(\s*\[[^\[\]]*\])*")
OPERAND = re.compile(r"`?[A-Za-z_$][\w$]*|\d*'[sS]?[bBoOdDhH][\w?]+|\d+")
LOGIC = re.compile(r"==|!=|<|>|&&|\|\||^\s*!|[^!=<>]!")


def is_ident(char):
    return char.isalnum() or char in "_$`'"


# ============================================================================
# Text of one line
# ============================================================================
def code_end(text):
    cut = text.find("//")
    return len(text) if cut < 0 else cut


def closing(text, start):
    depth = 0
    for i in range(start, code_end(text)):
        if text[i] in "([{":
            depth += 1
        elif text[i] in ")]}":
            depth -= 1
            if depth == 0:
                return i if text[i] == ")" else -1
    return -1


def top_level(text, start, end, chars):
    depth = 0
    for i in range(start, end):
        if text[i] in "([{":
            depth += 1
        elif text[i] in ")]}":
            depth -= 1
        elif depth == 0 and text[i] in chars:
            yield i


def assignment(text):
    """Start of the right-hand side of the first top-level = or <=."""
    for i in top_level(text, 0, code_end(text), "="):
        after = text[i + 1] if i + 1 < len(text) else ""
        before = text[i - 1] if i > 0 else ""
        if after == "=" or before in "=!>":
            continue
        return i + 1
    return -1


def statement_end(text, start):
    for i in top_level(text, start, code_end(text), ";"):
        return i
    return -1


# ============================================================================
# Region of a row
# ============================================================================
def difference(old, new):
    """Span of old and new that differs, widened to whole words."""
    start = 0
    while start < min(len(old), len(new)) and old[start] == new[start]:
        start += 1
    tail = 0
    while tail < min(len(old), len(new)) - start and old[-1 - tail] == new[-1 - tail]:
        tail += 1
    old_end, new_end = len(old) - tail, len(new) - tail

    cut_left = (start < old_end and is_ident(old[start])) or (start < new_end and is_ident(new[start]))
    while cut_left and start > 0 and is_ident(old[start - 1]):
        start -= 1
    cut_right = (old_end > start and is_ident(old[old_end - 1])) or (new_end > start and is_ident(new[new_end - 1]))
    while cut_right and old_end < len(old) and is_ident(old[old_end]):
        old_end += 1
        new_end += 1

    # A lone inserted or removed ~ or ! takes the primary after it
    if {old[start:old_end].strip(), new[start:new_end].strip()} in ({"", "~"}, {"", "!"}):
        found = PRIMARY.match(old, old_end + len(old[old_end:]) - len(old[old_end:].lstrip()))
        if found:
            grow = found.end() - old_end
            old_end += grow
            new_end += grow
    return start, old_end, new_end


def primary(old, new, span):
    start, old_end, new_end = span
    old_arm, new_arm = old[start:old_end], new[start:new_end]
    if not (PRIMARY.fullmatch(old_arm.strip()) and PRIMARY.fullmatch(new_arm.strip())):
        return None
    lead = len(old_arm) - len(old_arm.lstrip())
    if lead != len(new_arm) - len(new_arm.lstrip()):
        lead = 0
    trail = len(old_arm) - len(old_arm.rstrip())
    if trail != len(new_arm) - len(new_arm.rstrip()):
        trail = 0
    return start + lead, len(old) - old_end + trail


def group(old, new, span):
    """Innermost parenthesis group around the difference in both texts."""
    start, old_end, new_end = span
    shift = len(new) - len(old)
    for open_at in range(start - 1, -1, -1):
        if old[open_at] != "(":
            continue
        close_at = closing(old, open_at)
        if close_at < old_end or closing(new, open_at) != close_at + shift:
            continue
        if any(True for _ in top_level(old, open_at + 1, close_at, ",")):
            continue
        if any(True for _ in top_level(new, open_at + 1, close_at + shift, ",")):
            continue
        return open_at + 1, len(old) - close_at
    return None


def right_side(old, new, span):
    start, old_end, new_end = span
    rhs = assignment(old)
    if rhs < 0 or rhs > start or assignment(new) != rhs:
        return None
    end = statement_end(old, rhs)
    shift = len(new) - len(old)
    if end < old_end or statement_end(new, rhs) != end + shift:
        return None
    while rhs < start and old[rhs] == " ":
        rhs += 1
    return rhs, len(old) - end


def region(old, news):
    """Form and span (head, tail length) shared by every row of a line."""
    spans = [difference(old, new) for new in news]
    for form, find in (("primary", primary), ("group", group),
                       ("right-hand side", right_side)):
        found = [find(old, new, span) for new, span in zip(news, spans)]
        if found[0] is not None and all(f == found[0] for f in found):
            return form, found[0]
    if len(news) > 1:
        # Rows of one line that differ in form share the widest region
        for form, find in (("group", group), ("right-hand side", right_side)):
            head = min(s[0] for s in spans)
            old_end = max(s[1] for s in spans)
            wide = [(head, old_end, old_end + len(new) - len(old)) for new in news]
            found = [find(old, new, span) for new, span in zip(news, wide)]
            if None not in found and all(f == found[0] for f in found):
                return form, found[0]
    return None, None


# ============================================================================
# Signedness of an arm
# ============================================================================
def signed(arm, integers, macros, seen=()):
    text = arm
    while re.search(r"\[[^\[\]]*\]", text):
        text = re.sub(r"\[[^\[\]]*\]", "", text)
    if "{" in text or LOGIC.search(text):
        return False
    if "$signed" in text:
        return True
    for operand in OPERAND.findall(text):
        if operand.startswith("`"):
            name = operand[1:]
            if name in seen or name not in macros or not signed(macros[name], integers, macros, seen + (name,)):
                return False
        elif "'" in operand:
            if not re.search(r"'[sS]", operand):
                return False
        elif not operand.isdigit() and operand not in integers:
            return False
    return True


def integer_names(text):
    names = set()
    for found in re.finditer(r"\b(?:integer|genvar|int)\s+([\w\s,]+?)\s*[;=]", text):
        names.update(n.strip() for n in found.group(1).split(","))
    return names


def read_macros(folder):
    macros = {}
    for name in sorted(os.listdir(folder)):
        with open(os.path.join(folder, name)) as handle:
            for found in re.finditer(r"^\s*`define\s+(\w+)\s+([^\n/]*)", handle.read(), re.M):
                macros[found.group(1)] = found.group(2).strip()
    return macros


# ============================================================================
# Main
# ============================================================================
def main():
    table, copy = sys.argv[1], sys.argv[2]
    rows = []
    with open(table) as handle:
        for text in handle:
            fields = text.rstrip("\n").split("\t")
            if len(fields) == 7 and fields[0].isdigit():
                rows.append(fields)

    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree("rtl", os.path.join(copy, "rtl"))
    macros = read_macros("rtl/include")

    # Nearest line holding the old text, as dv/mutants/apply.sh finds it
    files = {}
    placed = {}
    states = {}
    for row_id, where, _, _, old, new, recorded in rows:
        name, line = where.rsplit(":", 1)
        if name not in files:
            with open(name) as handle:
                files[name] = handle.read().split("\n")
        hits = [n for n, text in enumerate(files[name], 1) if old in text]
        if not hits:
            states[row_id] = ("lost", where, "")
            continue
        target = min(hits, key=lambda n: (abs(n - int(line)), n))
        states[row_id] = ("found", "%s:%d" % (name, target), "")
        if recorded not in ("lost", "equivalent"):
            placed.setdefault((name, target), []).append((row_id, old, new))

    failed = False
    for (name, target), line_rows in sorted(placed.items()):
        text = files[name][target - 1]
        news = []
        for row_id, old, new in line_rows:
            at = text.index(old)
            news.append(text[:at] + new + text[at + len(old):])
        form, span = region(text, news)
        if form is None:
            failed = True
            for row_id, _, _ in line_rows:
                states[row_id] = ("no region", "%s:%d" % (name, target), "")
            continue
        head, tail = span
        old_arm = text[head:len(text) - tail]
        integers = integer_names("\n".join(files[name]))
        chain = []
        for (row_id, _, _), new in zip(line_rows, news):
            new_arm = new[head:len(new) - tail]
            if signed(new_arm, integers, macros) != signed(old_arm, integers, macros):
                failed = True
                states[row_id] = ("signedness differs", "%s:%d" % (name, target), form)
                continue
            chain.append("(%s == %s) ? (%s)" % (SELECT, row_id, new_arm.strip()))
            shared = " shared" if len(line_rows) > 1 else ""
            states[row_id] = ("muxed", "%s:%d" % (name, target), form + shared)
        mux = "(" + " : ".join(chain + ["(%s))" % old_arm.strip()])
        with open(os.path.join(copy, name)) as handle:
            lines = handle.read().split("\n")
        gap = " " if head and text[head - 1] not in " (" else ""
        lines[target - 1] = text[:head] + gap + mux + text[len(text) - tail:]
        with open(os.path.join(copy, name), "w") as handle:
            handle.write("\n".join(lines))

    with open(os.path.join(copy, "rows.tsv"), "w") as handle:
        for row in rows:
            state, where, form = states[row[0]]
            handle.write("\t".join((row[0], state, where, form)) + "\n")
            print("mutant %s: %s %s%s" % (row[0], state, where, " (%s)" % form if form else ""))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
