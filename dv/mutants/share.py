#!/usr/bin/env python3
# ============================================================================
# share.py : rewrite planted lines as run-time selections
# ============================================================================
"""usage: share.py COPY TABLE ID...

Rewrites each named row's line in COPY so that it holds both its old and its
new form, chosen by gsw_mutant_pkg::fault, and prints the ids it placed. A
row whose line fits none of the forms below is left for a copy of its own."""

import re
import sys

ASSIGN = re.compile(r"^(\s*(?:assign\s+)?[\w.\[\]]+\s*(?:<=|=)\s+)(.+);(\s*(?://.*)?)$")
CONDITION = re.compile(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*)\((.+)\)(\s*begin\s*(?://.*)?)$")
COMPARE = {"==", "!=", "<", "<=", ">", ">="}
OPERAND = re.compile(r"^(?:!?[\w.\[\]]+|\d*'[bdho][\da-fA-F_]+|\w+'\([\w']+\))$")
LOOSE = {"", "&&", "||", "(", ")", "?", ":", ",", ";", "=", "<="}


def select(fault, new, old):
    return f"(gsw_mutant_pkg::fault == 32'd{fault}) ? ({new}) : ({old})"


def whole(fault, before, after):
    """A line that is one assignment or one if condition."""
    for form in (ASSIGN, CONDITION):
        old, new = form.match(before), form.match(after)
        if not old or not new:
            continue
        if old.group(1) != new.group(1) or old.group(3) != new.group(3):
            return None
        choice = select(fault, new.group(2), old.group(2))
        if form is CONDITION:
            choice = f"({choice})"
        return old.group(1) + choice + (";" if form is ASSIGN else "") + old.group(3)
    return None


def neighbour(text, step):
    """The token next to an operand, on the left (step -1) or the right."""
    text = text.strip()
    if not text:
        return ""
    if step < 0:
        return re.split(r"[\s(]", text)[-1] or "("
    return re.split(r"[\s)]", text)[0] or ")"


def operand(text, start, step):
    """Bounds of the bracketed token that begins at start and runs by step."""
    depth, index = 0, start
    while 0 <= index < len(text):
        char = text[index]
        if char in "([{" if step > 0 else char in ")]}":
            depth += 1
        elif char in ")]}" if step > 0 else char in "([{":
            if depth == 0:
                break
            depth -= 1
        elif depth == 0 and (char.isspace() or char in ",;"):
            break
        index += step
    return index


def fragment(fault, before, old, new, following):
    """A comparison swapped, or one operand replaced, inside a longer statement."""
    at = before.find(old)
    old_words, new_words = old.split(), new.split()
    head = 0
    while head < min(len(old_words), len(new_words)) and old_words[head] == new_words[head]:
        head += 1
    if len(old_words) - head != 1 or len(new_words) - head != 1:
        return None
    old_core, new_core = old_words[head], new_words[head]
    core_at = before.find(old_core, at)

    if old_core in COMPARE and new_core in COMPARE:
        left_end = core_at - 1
        while left_end >= 0 and before[left_end].isspace():
            left_end -= 1
        left = operand(before, left_end, -1) + 1
        right_start = core_at + len(old_core)
        while right_start < len(before) and before[right_start].isspace():
            right_start += 1
        right = operand(before, right_start, 1)
        tail = before[right:] if before[right:].strip() else following
        if neighbour(before[:left], -1) not in LOOSE or neighbour(tail, 1) not in LOOSE:
            return None
        first, second = before[left:left_end + 1], before[right_start:right]
        choice = select(fault, f"{first} {new_core} {second}", f"{first} {old_core} {second}")
        return before[:left] + f"({choice})" + before[right:]

    if OPERAND.match(old_core) and OPERAND.match(new_core):
        choice = select(fault, new_core, old_core)
        return before[:core_at] + f"({choice})" + before[core_at + len(old_core):]
    return None


def main():
    copy, table, wanted = sys.argv[1], sys.argv[2], set(sys.argv[3:])
    lines, touched = {}, set()
    with open(table) as rows:
        for row in rows:
            if row.startswith("#"):
                continue
            fault, _, path, number, _, old, new, _ = row.rstrip("\n").split("\t")
            if fault not in wanted or (path, number) in touched:
                continue
            if path not in lines:
                with open(f"{copy}/{path}") as source:
                    lines[path] = source.read().split("\n")
            text = lines[path]
            index = int(number) - 1
            if index >= len(text) or old not in text[index]:
                continue
            before = text[index]
            after = before.replace(old, new, 1)
            following = next((line for line in text[index + 1:] if line.strip()), "")
            shared = whole(fault, before, after) or fragment(fault, before, old, new, following)
            if shared:
                text[index] = shared
                touched.add((path, number))
                print(fault)
    for path, text in lines.items():
        with open(f"{copy}/{path}", "w") as source:
            source.write("\n".join(text))


if __name__ == "__main__":
    main()
