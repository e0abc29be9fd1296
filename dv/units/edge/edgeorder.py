"""Shard windows and per-destination edge order, written from the specification"""

import re
from pathlib import Path

DEFS = Path(__file__).resolve().parents[3] / "rtl" / "bw_defs.vh"


def read_fields():
    """Bit ranges of the descriptor and work-unit info fields"""
    fields = {}
    for line in DEFS.read_text().splitlines():
        match = re.match(r"`define\s+BW_(D|WUI)_(\w+)\s+(\d+)(?::(\d+))?\s*$", line)
        if match:
            high = int(match.group(3))
            low = int(match.group(4)) if match.group(4) else high
            fields[f"{match.group(1)}_{match.group(2)}"] = (high, low)
    return fields


FIELDS = read_fields()


def put(value, name, field):
    high, low = FIELDS[name]
    assert 0 <= field < (1 << (high - low + 1)), (name, field)
    return value | (field << low)


def window_height(flen_in, bf16, buffer_slots=4096):
    """Half the input-buffer slots for rows of this length"""
    row_bytes = flen_in * (2 if bf16 else 1)
    beats = -(-row_bytes // 64)
    stride = beats if row_bytes % 64 == 0 else beats + 1
    slots = buffer_slots
    while slots * stride > 2 * buffer_slots:
        slots //= 2
    return slots // 2


def column_terms(column, vertex, with_self):
    """Terms of one destination in summation order: (row, kind, index)"""
    terms = []
    placed = not with_self
    for edge, row in column:
        if not placed and vertex <= row:
            terms.append((vertex, "self", vertex))
            placed = True
        terms.append((row, "edge", edge))
    if not placed:
        terms.append((vertex, "self", vertex))
    return terms


def windows(columns, height):
    """Split the terms of every column into shard windows.

    columns is a list of term lists in summation order. Each window starts at
    the smallest row not yet consumed and holds every term whose row is below
    start + height. The result is a list of windows, each a list of
    (column, [terms]) in ascending column.
    """
    cursor = [0] * len(columns)
    result = []
    while True:
        heads = [terms[cursor[col]][0] for col, terms in enumerate(columns) if cursor[col] < len(terms)]
        if not heads:
            return result
        start = min(heads)
        end = start + height - 1
        window = []
        for col, terms in enumerate(columns):
            run = []
            while cursor[col] < len(terms) and terms[cursor[col]][0] <= end:
                run.append(terms[cursor[col]])
                cursor[col] += 1
            if run:
                window.append((col, run))
        result.append(window)


def expected_stream(columns, height, iv_offset):
    """Edge items with flags, and the distinct rows of every window"""
    items = []
    rows = []
    started = [False] * len(columns)
    remaining = [len(terms) for terms in columns]
    for window in windows(columns, height):
        window_rows = set()
        for col, run in window:
            for position, (row, kind, index) in enumerate(run):
                remaining[col] -= 1
                items.append({
                    "src": row,
                    "dst": iv_offset + col,
                    "self": kind == "self",
                    "index": index,
                    "run_first": position == 0,
                    "run_last": position == len(run) - 1,
                    "dst_first": not started[col],
                    "dst_last": remaining[col] == 0,
                    "win_last": False,
                })
                started[col] = True
                window_rows.add(row)
        items[-1]["win_last"] = True
        rows.append(window_rows)
    return items, rows
