#!/usr/bin/env python3
"""Row schedule of the back end and the check of an issue trace (doc/algorithm.rst, Back-end schedule).

The row schedule chooses a row at the first slot start at which it is ready and leaves out the
issue queue of the Issue section, so its issue cycles are those of an issue side without
offsets of its own, not the design's. An issue trace is checked against the slot timeline and the
passes.
"""

import argparse
import math
import re
import sys
from dataclasses import dataclass, field

GROUP_PIXELS = 16
PERIOD_SLOTS = 16
COARSE_ROWS = 4
POST_ROW_BUFFERS = 2
LOOP_EXTRA = 34
# slot 0 of a frame starts this many cycles after the back end takes the frame
SLOT_ORIGIN = 22
NEVER = math.inf


@dataclass
class Timing:
    """Offsets that the specification leaves to the implementation, in cycles."""
    # level-0 I row present after its input line end, and each further level after the
    # last finer row that its filter reads
    i_present: tuple = (0, 0, 0, 0, 0)
    # back-end start after the first beat of its frame (when the back end is idle)
    start: int = 0
    # J row resident after its band slot is free; None makes every J row resident at once
    j_fill: tuple = None
    # flow row buffer freed after the final update of the row's last pixel
    post: int = 0
    # last write response of a flow row after its buffer is freed
    write: int = 0


@dataclass
class Config:
    width: int
    height: int
    levels: int = 4
    window: int = 11
    iterations: int = 1
    warp_rows: int = 4
    v_range: int = 31
    max_levels: int = 4
    line_period: int = 8500
    vblank: int = 16
    frames: int = 1
    timing: Timing = field(default_factory=Timing)

    @property
    def half(self):
        return (self.window - 1) // 2

    @property
    def slot(self):
        return max(2, -(-self.window // self.warp_rows))

    @property
    def loop(self):
        return self.slot + LOOP_EXTRA

    @property
    def pass_slots(self):
        return max(GROUP_PIXELS, -(-self.loop // self.slot))


@dataclass
class Row:
    level: int
    row: int
    first_slot: int
    last_slot: int
    start: int
    last_start: int
    complete: int
    next_slot_start: int


@dataclass
class Frame:
    number: int
    input_start: int
    line_end: list
    backend_start: int
    sizes: list
    present: list
    rows: list = field(default_factory=list)
    by_level: list = field(default_factory=list)
    choices: list = field(default_factory=list)
    end: int = 0


def level_sizes(width, height, levels):
    sizes = [(width, height)]
    for _ in range(1, levels):
        w, h = sizes[-1]
        sizes.append(((w + 1) // 2, (h + 1) // 2))
    return sizes


def v_rows(v_range, level):
    return -(-v_range // (1 << level))


def row_slots(width, iterations, pass_slots):
    total = 0
    for first in range(0, width, GROUP_PIXELS):
        group = min(GROUP_PIXELS, width - first)
        total += (iterations - 1) * max(group, pass_slots) + group
    return total


def line_cycles(cfg):
    """LINE_CYCLES of doc/interface.rst (Schedule rate)."""
    sizes = level_sizes(cfg.width, cfg.height, cfg.levels)
    total = sum(row_slots(w, cfg.iterations, cfg.pass_slots) << (cfg.levels - 1 - level)
                for level, (w, _) in enumerate(sizes))
    cycles = cfg.slot * total + -(-total // PERIOD_SLOTS)
    return -(-cycles // (1 << (cfg.levels - 1)))


def lookahead_rows(levels, half):
    """Level-l input lookahead of the architecture: h + 1 at the coarsest, 2 x + 3 below."""
    rows = [0] * levels
    rows[levels - 1] = half + 1
    for level in range(levels - 2, -1, -1):
        rows[level] = 2 * rows[level + 1] + 3
    return rows


def input_row_needed(sizes, half, level, row):
    """Last input row that level-l row r depends on through its I rows and coarse flows."""
    last = min(row + half + 1, sizes[level][1] - 1)
    for finer in range(level - 1, -1, -1):
        last = min(2 * last + 2, sizes[finer][1] - 1)
    if level + 1 < len(sizes):
        coarse_last = sizes[level + 1][1] - 1
        for coarse in (row // 2, min((row + 1) // 2, coarse_last)):
            last = max(last, input_row_needed(sizes, half, level + 1, coarse))
    return last


def round8(value):
    return -(-value // 8) * 8


def i_depths(cfg):
    """I ring depths of the build, taken at the largest window."""
    half = 5
    return [round8(rows + half + 3) for rows in lookahead_rows(cfg.max_levels, half)]


def j_depths(cfg):
    half = 5
    return [round8(2 * v_rows(cfg.v_range, level) + 2 * half + 4)
            for level in range(cfg.max_levels)]


class Schedule:

    def __init__(self, cfg):
        self.cfg = cfg
        self.frames = []
        # ring counters per level, continuing across frames
        self.i_next = [0] * cfg.levels
        self.j_next = [0] * cfg.levels
        self.i_release = [dict() for _ in range(cfg.levels)]
        self.j_release = [dict() for _ in range(cfg.levels)]
        self.j_resident = [dict() for _ in range(cfg.levels)]
        # ring rows that a frame uses; the others are padding up to a multiple of 8
        self.i_used = [set() for _ in range(cfg.levels)]
        self.j_used = [set() for _ in range(cfg.levels)]
        self.j_depth = j_depths(cfg)

    def slot_time(self, frame, slot):
        return frame.backend_start + SLOT_ORIGIN + slot * self.cfg.slot + slot // PERIOD_SLOTS

    def input_timing(self, input_start):
        cfg = self.cfg
        sizes = level_sizes(cfg.width, cfg.height, cfg.levels)
        line_end = [input_start + y * cfg.line_period + cfg.width - 1 for y in range(cfg.height)]
        present = [[end + cfg.timing.i_present[0] for end in line_end]]
        for level in range(1, cfg.levels):
            below = present[-1]
            height = sizes[level][1]
            last = sizes[level - 1][1] - 1
            present.append([below[min(2 * row + 2, last)] + cfg.timing.i_present[level]
                            for row in range(height)])
        return sizes, line_end, present

    def run(self):
        cfg = self.cfg
        frame_cycles = (cfg.height + cfg.vblank) * cfg.line_period
        previous_end = -1
        for number in range(cfg.frames):
            input_start = cfg.vblank * cfg.line_period + number * frame_cycles
            sizes, line_end, present = self.input_timing(input_start)
            start = max(previous_end + 1, input_start + cfg.timing.start)
            frame = Frame(number, input_start, line_end, start, sizes, present)
            frame.by_level = [dict() for _ in range(cfg.levels)]
            self.frame_rings(frame)
            self.run_frame(frame)
            self.frames.append(frame)
            # the next frame is taken once the last flow row has its write responses
            last_row = frame.by_level[0][frame.sizes[0][1] - 1]
            previous_end = max(frame.end, last_row.complete + cfg.timing.post + cfg.timing.write)
        return self

    def frame_rings(self, frame):
        """Ring rows of this frame start at the next multiple of 8 of each level."""
        cfg = self.cfg
        frame.i_base = []
        frame.j_base = []
        for level in range(cfg.levels):
            frame.i_base.append(round8(self.i_next[level]))
            frame.j_base.append(round8(self.j_next[level]))
            height = frame.sizes[level][1]
            self.i_next[level] = frame.i_base[level] + height
            self.j_next[level] = frame.j_base[level] + height
            self.i_used[level].update(range(frame.i_base[level], self.i_next[level]))
            self.j_used[level].update(range(frame.j_base[level], self.j_next[level]))

    def j_time(self, frame, level, row):
        """Residency of a J row: its ring slot free, then the fill time of its level."""
        timing = self.cfg.timing
        if timing.j_fill is None:
            return -NEVER
        earlier = frame.j_base[level] + row - self.j_depth[level]
        free = frame.backend_start
        if earlier in self.j_used[level]:
            free = self.j_release[level].get(earlier, NEVER)
        return max(free, frame.backend_start) + timing.j_fill[level]

    def ready_time(self, frame, level, row):
        """First cycle at whose end every condition of the row holds, NEVER if not yet known."""
        cfg = self.cfg
        width, height = frame.sizes[level]
        half = cfg.half
        events = [frame.present[level][min(row + half + 1, height - 1)]]
        if level < cfg.levels - 1:
            coarse = frame.by_level[level + 1]
            coarse_last = frame.sizes[level + 1][1] - 1
            for needed in (row // 2, min((row + 1) // 2, coarse_last)):
                events.append(coarse[needed].complete if needed in coarse else NEVER)
        v_l = v_rows(cfg.v_range, level)
        for j_row in range(max(0, row - v_l - half), min(height - 1, row + v_l + half + 1) + 1):
            events.append(self.j_time(frame, level, j_row))
        if level >= 1 and row >= COARSE_ROWS:
            events.append(self.coarse_release(frame, level, row - COARSE_ROWS))
        if level == 0 and row >= POST_ROW_BUFFERS:
            earlier = frame.by_level[0].get(row - POST_ROW_BUFFERS)
            events.append(earlier.complete + cfg.timing.post if earlier else NEVER)
        return max(events)

    def coarse_release(self, frame, level, row):
        """Level-l coarse row q is released after level-(l-1) row min(2q + 1, H - 1)."""
        finer_last = frame.sizes[level - 1][1] - 1
        reader = frame.by_level[level - 1].get(min(2 * row + 1, finer_last))
        return reader.next_slot_start if reader else NEVER

    def run_frame(self, frame):
        cfg = self.cfg
        slots = [row_slots(w, cfg.iterations, cfg.pass_slots) for w, _ in frame.sizes]
        next_row = [0] * cfg.levels
        slot = 0
        while any(next_row[level] < frame.sizes[level][1] for level in range(cfg.levels)):
            now = self.slot_time(frame, slot)
            ready = {}
            for level in range(cfg.levels):
                if next_row[level] < frame.sizes[level][1]:
                    ready[level] = self.ready_time(frame, level, next_row[level])
            # state at the end of the previous cycle
            chosen = [level for level, time in ready.items() if time <= now - 1]
            if not chosen:
                earliest = min(ready.values())
                if earliest == NEVER:
                    raise RuntimeError(f"frame {frame.number}: no row can become ready "
                                       f"at slot {slot}")
                target = int(earliest) + 1
                while self.slot_time(frame, slot) < target:
                    slot += 1
                continue
            level = min(chosen, key=lambda l: (next_row[l] << l, -l))
            row = next_row[level]
            choice = slot
            if row == 0:
                # dof_grad runs h preload passes of two cycles per pixel before row 0
                target = now + 2 * cfg.half * frame.sizes[level][0]
                while self.slot_time(frame, slot) < target:
                    slot += 1
                now = self.slot_time(frame, slot)
            last = slot + slots[level] - 1
            record = Row(level, row, slot, last, now, self.slot_time(frame, last),
                         self.slot_time(frame, last) + cfg.loop, self.slot_time(frame, last + 1))
            frame.rows.append(record)
            frame.by_level[level][row] = record
            frame.choices.append((choice, level, row, sorted(chosen)))
            self.releases(frame, record)
            next_row[level] += 1
            slot = last + 1
        frame.end = self.slot_time(frame, slot) - 1

    def releases(self, frame, record):
        """I and J rows whose last reader is this row, released at the next slot start."""
        cfg = self.cfg
        level, row = record.level, record.row
        height = frame.sizes[level][1]
        v_l = v_rows(cfg.v_range, level)
        for q in range(height):
            if min(q + cfg.half, height - 1) == row:
                self.i_release[level][frame.i_base[level] + q] = record.next_slot_start
            if min(q + v_l + cfg.half, height - 1) == row:
                self.j_release[level][frame.j_base[level] + q] = record.next_slot_start

    def ring_check(self):
        """Largest wait of an I row for its ring slot per level, negative where none waits."""
        depths = i_depths(self.cfg)
        waits = [-NEVER] * self.cfg.levels
        for frame in self.frames:
            for level in range(self.cfg.levels):
                for row, time in enumerate(frame.present[level]):
                    ring = frame.i_base[level] + row - depths[level]
                    if ring not in self.i_used[level]:
                        continue
                    free = self.i_release[level].get(ring, NEVER)
                    waits[level] = max(waits[level], free - time)
        return waits

    def issue_times(self, frame):
        """Cycle of every pixel-iteration issue of a frame, keyed by (level, row, x, iteration)."""
        cfg = self.cfg
        times = {}
        for record in frame.rows:
            width = frame.sizes[record.level][0]
            slot = record.first_slot
            for first in range(0, width, GROUP_PIXELS):
                count = min(GROUP_PIXELS, width - first)
                for iteration in range(1, cfg.iterations + 1):
                    for pixel in range(count):
                        key = (record.level, record.row, first + pixel, iteration)
                        times[key] = self.slot_time(frame, slot + pixel)
                    slot += count if iteration == cfg.iterations else max(count, cfg.pass_slots)
        return times

    def latencies(self, frame):
        """Level-0 rows: cycles from the input line end to the final update and to completion."""
        timing = self.cfg.timing
        result = []
        for row in range(frame.sizes[0][1]):
            record = frame.by_level[0][row]
            solved = record.complete - frame.line_end[row]
            result.append((solved, solved + timing.post + timing.write))
        return result

    def input_needed(self, frame):
        """Last input row present when each level-0 row is chosen."""
        needed = []
        for row in range(frame.sizes[0][1]):
            start = frame.by_level[0][row].start
            arrived = [y for y, time in enumerate(frame.present[0]) if time <= start - 1]
            needed.append(arrived[-1] if arrived else -1)
        return needed


@dataclass
class TraceFrame:
    number: int
    start: int


class Trace:
    """Events at the scheduler's ports and its issues, as the testbench probe writes them."""

    def __init__(self, path):
        self.settings = {}
        self.frames = []
        self.bases = {}
        self.credits = []
        self.issues = []
        self.i_events = None
        self.j_events = None
        with open(path) as lines:
            for number, line in enumerate(lines, 1):
                words = line.split()
                if not words:
                    continue
                self.parse(words, f"{path}:{number}")
        if not self.settings:
            raise ValueError(f"{path}: no config line")

    def parse(self, words, where):
        kind, values = words[0], words[1:]
        try:
            if kind == "config":
                self.settings = {name: int(value) for name, value in zip(values[::2], values[1::2])}
                levels = self.settings["max_levels"]
                self.i_events = [[] for _ in range(levels)]
                self.j_events = [[] for _ in range(levels)]
            elif kind == "front":
                self.bases[int(values[1])] = [int(value) for value in values[2:]]
            elif kind == "start":
                self.frames.append(TraceFrame(int(values[1]), int(values[0])))
            elif kind in ("i", "j"):
                events = self.i_events if kind == "i" else self.j_events
                events[int(values[1])].append((int(values[0]), int(values[2])))
            elif kind == "credit":
                self.credits.append(int(values[0]))
            elif kind == "issue":
                self.issues.append(tuple(int(value) for value in values[:5]))
            else:
                raise ValueError(kind)
        except (ValueError, IndexError, KeyError, TypeError) as error:
            raise ValueError(f"{where}: unreadable line ({error})") from None

    def distance(self, pointer, base):
        bits = self.settings["ring_bits"]
        difference = (pointer - base) % (1 << bits)
        return difference - (1 << bits) if difference >= 1 << (bits - 1) else difference

    def rows_at(self, events, base, height):
        """First cycle at which each row of a frame shows as present behind a ring pointer."""
        times = [NEVER] * height
        reached = 0
        for cycle, pointer in events:
            rows = min(height, self.distance(pointer, base))
            while reached < rows:
                times[reached] = cycle
                reached += 1
        return times

    def config(self):
        settings = self.settings
        return Config(settings["width"], settings["height"], settings["levels"], settings["window"],
                      settings["iterations"], settings["warp_rows"], settings["v_range"],
                      settings["max_levels"], frames=len(self.frames))


def slot_number(cfg, origin, cycle):
    """Slot of the frame that starts at a cycle, None where no slot starts."""
    period, offset = divmod(cycle - origin, PERIOD_SLOTS * cfg.slot + 1)
    if cycle < origin or offset % cfg.slot or offset >= PERIOD_SLOTS * cfg.slot:
        return None
    return period * PERIOD_SLOTS + offset // cfg.slot


def check_frame(cfg, origin, issues, sizes):
    """Issues of one frame against the slot timeline and the passes; a list of differences."""
    differences = []
    groups = {}
    for cycle, level, row, x, iteration in issues:
        key = (level, row, x - x % GROUP_PIXELS)
        slot = slot_number(cfg, origin, cycle)
        if slot is None:
            differences.append((cycle, level, row, x, iteration, "a slot start",
                                f"cycle {cycle - origin}"))
            continue
        groups.setdefault(key, {})[(x, iteration)] = (slot, cycle)

    # pass 1 takes a slot per pixel, left to right, with idle slots where a context waits; every
    # later pass follows from its first slot
    order = sorted(groups.items(), key=lambda item: min(slot for slot, _ in item[1].values()))
    last_slot = -1
    next_row = {}
    for (level, row, first), issued in order:
        count = min(GROUP_PIXELS, sizes[level][0] - first)
        expected_row = next_row.get(level, (0, 0))
        if (row, first) != expected_row:
            cycle = min(cycle for _, cycle in issued.values())
            differences.append((cycle, level, row, first, 1,
                                f"row {expected_row[0]} group at x {expected_row[1]} next",
                                f"row {row} group at x {first}"))
        if first + count == sizes[level][0]:
            next_row[level] = (row + 1, 0)
        else:
            next_row[level] = (row, first + count)
        idle = 0
        start = None
        previous = None
        for pixel in range(count):
            x = first + pixel
            if (x, 1) not in issued:
                differences.append((NEVER, level, row, x, 1, "an issue", "none"))
                continue
            slot, cycle = issued[(x, 1)]
            if start is None:
                start = slot
                if slot <= last_slot:
                    differences.append((cycle, level, row, x, 1,
                                        f"a slot after slot {last_slot}", f"slot {slot}"))
            elif slot <= previous:
                differences.append((cycle, level, row, x, 1, f"a slot after slot {previous}",
                                    f"slot {slot}"))
            previous = slot
            idle = slot - start - pixel
        if start is None:
            continue
        end = previous
        for iteration in range(2, cfg.iterations + 1):
            for pixel in range(count):
                x = first + pixel
                slot = start + idle + (iteration - 1) * max(count, cfg.pass_slots) + pixel
                actual = issued.get((x, iteration))
                if actual is None or actual[0] != slot:
                    cycle = actual[1] if actual else NEVER
                    differences.append((cycle, level, row, x, iteration, f"slot {slot}",
                                        f"slot {actual[0]}" if actual else "none"))
                end = max(end, slot)
        extra = [key for key in issued if key[1] > cfg.iterations or key[1] < 1]
        for x, iteration in extra:
            differences.append((issued[(x, iteration)][1], level, row, x, iteration, "no issue",
                                f"slot {issued[(x, iteration)][0]}"))
        last_slot = end
    for level, (width, height) in enumerate(sizes):
        if next_row.get(level, (0, 0)) != (height, 0):
            differences.append((NEVER, level, *next_row.get(level, (0, 0)), 1,
                                f"{height} rows", "fewer"))
    return sorted(differences, key=lambda item: item[0])


def check_ready(cfg, trace, record, origin, issues, sizes):
    """Conditions 1 to 3 of a row's readiness at its first issue, from the trace's port events."""
    differences = []
    base = trace.bases.get(record.number)
    if base is None:
        return [(NEVER, 0, 0, 0, 1, "a front record of the frame", "none")]
    first = {}
    last = {}
    for cycle, level, row, _, _ in issues:
        first[(level, row)] = min(first.get((level, row), NEVER), cycle)
        last[(level, row)] = max(last.get((level, row), -NEVER), cycle)
    present = [trace.rows_at(trace.i_events[level], base[level], height)
               for level, (_, height) in enumerate(sizes)]
    resident = [trace.rows_at(trace.j_events[level], base[level], height)
                for level, (_, height) in enumerate(sizes)]
    for (level, row), start in sorted(first.items(), key=lambda item: item[1]):
        height = sizes[level][1]
        needed = min(row + cfg.half + 1, height - 1)
        if present[level][needed] >= start:
            differences.append((start, level, row, 0, 1, f"I row {needed} present before",
                                f"at {present[level][needed] - origin}"))
        v_l = v_rows(cfg.v_range, level)
        rows = range(max(0, row - v_l - cfg.half), min(height - 1, row + v_l + cfg.half + 1) + 1)
        latest = max(resident[level][j_row] for j_row in rows)
        if latest >= start:
            differences.append((start, level, row, 0, 1, "J rows resident before",
                                f"at {latest - origin}"))
        if level + 1 < cfg.levels:
            coarse_last = sizes[level + 1][1] - 1
            for coarse in (row // 2, min((row + 1) // 2, coarse_last)):
                done = last.get((level + 1, coarse), NEVER) + cfg.loop
                if done > start:
                    differences.append((start, level, row, 0, 1,
                                        f"coarse row {coarse} complete before",
                                        f"at {done - origin}"))
    return differences


def check_buffers(trace):
    """Level-0 rows start only with one of the flow row buffers free; a list of differences."""
    differences = []
    starts = sorted(cycle for cycle, level, _, x, iteration in trace.issues
                    if level == 0 and x == 0 and iteration == 1)
    credits = sorted(trace.credits)
    returned = 0
    for taken, cycle in enumerate(starts):
        while returned < len(credits) and credits[returned] <= cycle:
            returned += 1
        if taken - returned >= POST_ROW_BUFFERS:
            differences.append((cycle, 0, taken, 0, 1,
                                f"at most {POST_ROW_BUFFERS} rows without a credit",
                                f"{taken - returned + 1}"))
    return differences


def compare_issues(path, limit=10):
    """Issue cycles of a trace against the slot timeline and the passes; 0 if they agree."""
    trace = Trace(path)
    cfg = trace.config()
    sizes = level_sizes(cfg.width, cfg.height, cfg.levels)
    print(f"{path}: {cfg.width}x{cfg.height}, L={cfg.levels}, W={cfg.window}, "
          f"K={cfg.iterations}, WARP_ROWS={cfg.warp_rows}, slot {cfg.slot} cycles, "
          f"loop {cfg.loop} cycles, P {cfg.pass_slots}, {len(trace.frames)} frames, "
          f"{len(trace.issues)} issues")
    if not trace.frames or not trace.issues:
        print("the trace holds no frame start or no issue")
        return 1
    status = 0
    starts = [frame.start for frame in trace.frames] + [NEVER]
    for index, record in enumerate(trace.frames):
        origin = record.start + SLOT_ORIGIN
        issues = [issue for issue in trace.issues if starts[index] <= issue[0] < starts[index + 1]]
        differences = sorted(check_frame(cfg, origin, issues, sizes) +
                             check_ready(cfg, trace, record, origin, issues, sizes),
                             key=lambda item: item[0])
        print(f"frame {record.number}: {len(issues)} issues from slot 0 at cycle {origin}, "
              f"{len(differences)} differ")
        for cycle, level, row, x, iteration, expected, actual in differences[:limit]:
            print(f"  level {level} pixel ({x}, {row}) iteration {iteration}: expected {expected}, "
                  f"design {actual}")
        if differences:
            status = 1
    buffers = check_buffers(trace)
    print(f"level-0 rows started without a flow row buffer: {len(buffers)}")
    for cycle, _, taken, _, _, expected, actual in buffers[:limit]:
        print(f"  level-0 row start {taken} of the run at cycle {cycle}: expected {expected}, "
              f"design {actual}")
    if buffers:
        status = 1
    return status


def compare(schedule, path, period):
    """Row completions of a testbench log against the model's final updates, in cycles."""
    pattern = re.compile(r"^frame (\d+) latency in line periods: worst \S+ at row \d+, "
                         r"rows:(.*)$", re.M)
    found = pattern.findall(open(path, errors="replace").read())
    if not found:
        print(f"{path}: no row latencies")
        return 1
    print(f"\nrow completion in {path} minus the model's final update, cycles")
    for number, rows in found:
        number = int(number)
        if number >= len(schedule.frames):
            continue
        measured = [float(value) * period for value in rows.split()]
        model = [solved for solved, _ in schedule.latencies(schedule.frames[number])]
        offsets = [round(rtl - solved) for rtl, solved in zip(measured, model)]
        print(f"frame {number}: {len(offsets)} rows, offset {min(offsets)} to {max(offsets)}, "
              f"mean {sum(offsets) / len(offsets):.0f}")
    return 0


def parse_size(text):
    width, height = text.lower().split("x")
    return int(width), int(height)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--size", default="1920x1080")
    parser.add_argument("--levels", type=int, default=4)
    parser.add_argument("--window", type=int, default=11)
    parser.add_argument("--iterations", type=int, default=1)
    parser.add_argument("--warp-rows", type=int, default=4)
    parser.add_argument("--v-range", type=int, default=31)
    parser.add_argument("--line-period", type=int, default=8500)
    parser.add_argument("--vblank", type=int, default=16)
    parser.add_argument("--frames", type=int, default=3)
    parser.add_argument("--latency", type=int, default=1150,
                        help="fixed DRAM latency for the J fill estimate, cycles")
    parser.add_argument("--target", type=float, default=96.0)
    parser.add_argument("--compare", help="testbench log whose row latencies are compared")
    parser.add_argument("--issues", help="probe trace whose issue cycles are compared")
    arguments = parser.parse_args()

    if arguments.issues:
        try:
            return compare_issues(arguments.issues)
        except (OSError, ValueError) as error:
            print(f"{arguments.issues}: {error}")
            return 1

    width, height = parse_size(arguments.size)
    cfg = Config(width, height, arguments.levels, arguments.window, arguments.iterations,
                 arguments.warp_rows, arguments.v_range, max(4, arguments.levels),
                 arguments.line_period, arguments.vblank, arguments.frames)
    period = cfg.line_period
    print(f"{width}x{height}, L={cfg.levels}, W={cfg.window}, K={cfg.iterations}, "
          f"WARP_ROWS={cfg.warp_rows}, V_RANGE={cfg.v_range}, line period {period}, "
          f"vertical blanking {cfg.vblank}, {cfg.frames} frames")
    print(f"slot {cfg.slot} cycles, loop {cfg.loop} cycles, P {cfg.pass_slots}, "
          f"LINE_CYCLES {line_cycles(cfg)}")

    status = 0
    fills = {
        "J rows resident at once": None,
        f"J fill {arguments.latency} cycles plus one row of bursts":
            tuple(arguments.latency + 4 * -(-2 * w // 64) for w, _ in
                  level_sizes(width, height, cfg.levels)),
    }
    for label, fill in fills.items():
        cfg.timing = Timing(j_fill=fill)
        schedule = Schedule(cfg).run()
        print(f"\n{label}, every other offset 0")
        print("frame  worst solved latency (line periods, row)  last input row needed by row 0..3"
              "  back end ends (line periods after last input row)")
        worst_all = 0.0
        for frame in schedule.frames:
            latencies = [solved / period for solved, _ in schedule.latencies(frame)]
            worst = max(latencies)
            worst_row = latencies.index(worst)
            worst_all = max(worst_all, worst)
            needed = schedule.input_needed(frame)
            tail = (frame.end - frame.line_end[-1]) / period
            print(f"{frame.number:5}  {worst:8.2f} at row {worst_row:<27} "
                  f"{' '.join(str(n) for n in needed[:4]):<33} {tail:.2f}")
        waits = schedule.ring_check()
        print("largest I-ring wait per level, line periods (negative: the slot was free that long "
              "before): " + " ".join(f"{wait / period:.2f}" for wait in waits))
        margin = arguments.target - worst_all
        print(f"worst solved latency {worst_all:.2f} line periods, which leaves {margin:.2f} "
              f"line periods ({margin * period:.0f} cycles) of the {arguments.target:g}-line "
              "target for the post unit, the flow writes and their responses")
        if margin <= 0 or max(waits) > 0:
            status = 1
    if arguments.compare:
        cfg.timing = Timing()
        status |= compare(Schedule(cfg).run(), arguments.compare, period)
    return status


if __name__ == "__main__":
    sys.exit(main())
