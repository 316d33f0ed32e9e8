#!/usr/bin/env python3
"""Write XGEM delineator test vectors: python3 gen_vectors.py OUT_DIR SEED.

The stimulus is a series of XGTC frame payloads as the frame parser hands
them on, and the expected XGEM stream comes from the model below, which
walks the same words by the rules of the specification. Both are written
for each PON mode and for W = 32 and W = 64 (stim_MODE_wN.txt,
expect_MODE_wN.txt, MODE xgpon or xgspon), since the framing rules depend on
the mode, and the beat layout and the output packing on the width.

XG-PON pads an XGEM payload to 4 bytes and its payload runs to the end of
the XGTC frame. XGS-PON pads to 8 bytes with 0x55, and its payload ends a
word before the frame's end, which holds the trailer that the parser drops.

Stimulus lines, one a clock cycle unless noted:
  F SFC BWMAP PLOAMS          frame record
  C FIRST LAST TRUNC START KEEP ERRORED DATA   payload beat
  I N                         N cycles with nothing valid
  T SLOT VALID PORT OMCI KEY_TYPE   table slot write before the next cycle (no cycle)
  E                           end
Expected lines:
  B DATA KEEP LAST PORT KEY OPTIONS LF OMCI ERRORED SFC HDR_WORD KEY_TYPE
  N DELIVERED ERRORED IDLE OTHER CORRECTED LOSS_HEC LOSS_ERRORED LOSS_PLI
Keep and errored have one bit a lane, the first lane most significant.
"""

import os
import sys

import galois
import numpy as np

# the code's own field, computed in Python, because its JIT build costs 15 s a run
HEC_FIELD = galois.GF(2**6, irreducible_poly="x^6 + x + 1", compile="python-calculate")

XGTC_WORDS = 135_432 // 4
CW_WORDS = 216 // 4
# per mode: XGEM padding in bytes, and the first word after the payload
MODES = {"xgpon": (4, XGTC_WORDS), "xgspon": (8, XGTC_WORDS - 1)}
PAD_BYTE = 0x55
FIELD_BITS = 51
GENERATOR = 0b1_0101_0011_1001
IDLE_PORT = 0xFFFF
SLOTS = 4
MAX_PLI = (1 << 14) - 1
# the lookup sees the table this many cycles after the header's second word
LOOKUP_CYCLES = 6

BCH = galois.BCH(63, 51, extension_field=HEC_FIELD)


def poly_remainder(value, divisor):
    width = divisor.bit_length()
    while value.bit_length() >= width:
        value ^= divisor << (value.bit_length() - width)
    return value


def hec_encode(field, check=False):
    """64-bit XGEM header: 51-bit field, 12 BCH check bits, even parity."""
    value = (field << 12) | poly_remainder(field << 12, GENERATOR)
    if check:
        bits = galois.GF2(np.array([[(field >> (FIELD_BITS - 1 - i)) & 1
                                     for i in range(FIELD_BITS)]], dtype=np.uint8))
        row = BCH.encode(bits).view(np.ndarray)[0]
        coded = 0
        for bit in row:
            coded = (coded << 1) | int(bit)
        assert coded == value, "galois codeword differs from g(x) division"
    return (value << 1) | (bin(value).count("1") & 1)


def pack_field(pli, key, port, options, lf):
    return (pli << 37) | (key << 35) | (port << 19) | (options << 1) | lf


class Frame:
    """One XGTC frame's payload as words, with marks and the OLT's plan."""

    def __init__(self, sfc, bwmap_len, ploams, align, payload_end):
        self.sfc = sfc
        self.bwmap_len = bwmap_len
        self.ploams = ploams
        self.start = 1 + 2 * bwmap_len + 12 * ploams
        self.align = align
        self.payload_end = payload_end
        self.words = []
        self.errored = []
        self.received = None
        self.extra_empty_beat = False
        self.table = []
        self.full_rate = False
        self.budget = None

    @property
    def length(self):
        return self.payload_end - self.start

    def room(self):
        return self.length - len(self.words)

    def add(self, words):
        self.words.extend(words)
        self.errored.extend([False] * len(words))


def header_words(code):
    return [(code >> 32) & 0xFFFFFFFF, code & 0xFFFFFFFF]


def payload_words(rng, pli, align):
    data = rng.integers(0, 256, size=pli, dtype=np.uint8).tolist()
    pad = (-pli) % align
    if align == 4:
        # XG-PON padding of any value, which the receiver must drop
        data += rng.integers(1, 256, size=pad, dtype=np.uint8).tolist()
    else:
        data += [PAD_BYTE] * pad
    words = []
    for i in range(0, len(data), 4):
        words.append(int.from_bytes(bytes(data[i:i + 4]), "big"))
    return words


def flip_bits(rng, code, count):
    for position in rng.choice(64, size=count, replace=False):
        code ^= 1 << int(position)
    return code


class Generator:

    def __init__(self, seed, mode):
        self.rng = np.random.default_rng(seed)
        # key types draw from a stream of their own, so the other draws stay as they were
        self.key_rng = np.random.default_rng(seed + 1)
        self.align, self.payload_end = MODES[mode]
        self.sfc = int(self.rng.integers(0, 1 << 40))
        pool = set()
        while len(pool) < 8:
            port = int(self.rng.integers(0, 0xFFFF))
            pool.add(port)
        self.pool = sorted(pool)
        self.table = self.new_table()
        self.plan = {}
        self.headers = 0

    def new_table(self):
        rng = self.rng
        table = []
        for _ in range(SLOTS):
            choice = rng.random()
            if choice < 0.7:
                table.append((1, int(rng.choice(self.pool)), int(rng.random() < 0.3)))
            elif choice < 0.8:
                table.append((1, IDLE_PORT, 0))
            else:
                table.append((0, int(rng.choice(self.pool)), int(rng.random() < 0.5)))
        return [entry + (int(self.key_rng.integers(0, 4)),) for entry in table]

    def pick_port(self):
        rng = self.rng
        choice = rng.random()
        if choice < 0.55:
            return int(rng.choice(self.pool))
        if choice < 0.8:
            return IDLE_PORT
        return int(rng.integers(0, 0xFFFF))

    def xgem_frame(self, frame, pli, flips=0, port=None):
        rng = self.rng
        port = self.pick_port() if port is None else port
        if port == IDLE_PORT and rng.random() < 0.8:
            key, options, lf = 0, 0, 1
        else:
            key = int(rng.integers(0, 4))
            options = int(rng.integers(0, 1 << 18))
            lf = int(rng.integers(0, 2))
        field = pack_field(pli, key, port, options, lf)
        self.plan[frame.start + len(frame.words)] = (field, flips)
        self.headers += 1
        code = hec_encode(field, check=self.headers % 16 == 1)
        frame.add(header_words(flip_bits(rng, code, flips)))
        frame.add(payload_words(rng, pli, self.align))

    def fill_end(self, frame):
        # a remainder under 8 bytes is left to the receiver to skip
        rng = self.rng
        while frame.room() > 0:
            frame.add([int(rng.integers(0, 1 << 32))])

    def next_frame(self, big_header=False):
        rng = self.rng
        self.sfc += 1
        if big_header:
            bwmap_len = int(rng.integers(1500, 2048))
            ploams = int(rng.integers(150, 256))
        else:
            bwmap_len = int(rng.integers(0, 40))
            ploams = int(rng.integers(0, 4))
        frame = Frame(self.sfc, bwmap_len, ploams, self.align, self.payload_end)
        if rng.random() < 0.5:
            self.table = self.new_table()
        frame.table = list(self.table)
        return frame

    def random_pli(self, frame, small=False):
        rng = self.rng
        room = frame.room() - 2
        if small:
            top = self.align
        else:
            top = [4, 64, 1500, MAX_PLI][int(rng.integers(0, 4))]
        top = min(top, room * 4)
        return int(rng.integers(0, top + 1))

    def frame_mixed(self, frame, small=False, flips=False):
        rng = self.rng
        while frame.room() >= 2:
            count = 0
            if flips:
                count = int(rng.choice([0, 1, 2], p=[0.5, 0.25, 0.25]))
            self.xgem_frame(frame, self.random_pli(frame, small), count)
        self.fill_end(frame)

    def frame_hec_fail(self, frame):
        # headers with one and two bit errors, then one with three
        rng = self.rng
        cut_at = int(frame.budget * rng.uniform(0.3, 0.95))
        while frame.room() >= 2 and len(frame.words) < cut_at:
            count = int(rng.choice([0, 1, 2], p=[0.3, 0.35, 0.35]))
            self.xgem_frame(frame, self.random_pli(frame, rng.random() < 0.5), count)
        if frame.room() >= 2:
            self.xgem_frame(frame, self.random_pli(frame), 3)
        self.frame_mixed(frame)

    def frame_errored(self, frame):
        # runs of payload words from uncorrectable codewords, delivered
        # errored, until a header lands in one
        rng = self.rng
        self.frame_mixed(frame)
        headers = sorted(self.plan)
        for pos in headers:
            field, _ = self.plan[pos]
            words = (field >> 37) + 3 >> 2
            if words and rng.random() < 0.5:
                first = pos + 2 - frame.start + int(rng.integers(0, words))
                last = min(first + int(rng.integers(1, 60)), pos + 2 - frame.start + words)
                for i in range(first, last):
                    frame.errored[i] = True
                    if rng.random() < 0.1:
                        frame.words[i] ^= 1 << int(rng.integers(0, 32))
        late = [pos for pos in headers
                if 0.6 * frame.budget < pos - frame.start < frame.budget - 2]
        if late:
            pos = int(rng.choice(late))
            i = pos - frame.start
            which = int(rng.integers(0, 3))
            if frame.budget == frame.length or which == 0:
                # a header with a valid HEC and a wrong PLI
                field = pack_field(int(rng.integers(0, MAX_PLI + 1)), 0,
                                   int(rng.choice(self.pool)), 0, 1)
                frame.words[i:i + 2] = header_words(hec_encode(field))
            elif which == 1:
                frame.words[i:i + 2] = [int(rng.integers(0, 1 << 32)) for _ in range(2)]
            frame.errored[i + int(rng.integers(0, 2))] = True

    def frame_pli_past(self, frame, edge=False):
        # the last header's PLI runs past the payload, at the edge by one byte
        rng = self.rng
        stop = frame.length - int(rng.integers(3, 200))
        while frame.room() >= 2 and len(frame.words) < stop:
            self.xgem_frame(frame, self.random_pli(frame, rng.random() < 0.5))
        room = frame.room()
        if room >= 2:
            least = (room - 2) * 4 + 1
            pli = least if edge else int(rng.integers(least, min(MAX_PLI, least + 399) + 1))
            port = int(rng.choice([t[1] for t in frame.table if t[0]] or self.pool))
            field = pack_field(pli, 0, port, 0, 1)
            self.plan[frame.start + len(frame.words)] = (field, 0)
            frame.add(header_words(hec_encode(field)))
        self.fill_end(frame)

    def pli_past_edge(self, frame):
        self.frame_pli_past(frame, edge=True)

    def frame_min(self, frame):
        # back-to-back minimum frames, mostly for enabled ports
        rng = self.rng
        enabled = [t[1] for t in frame.table if t[0] and t[1] != IDLE_PORT] or [self.pool[0]]
        while frame.room() >= 2:
            port = int(rng.choice(enabled)) if rng.random() < 0.85 else self.pick_port()
            pli = int(rng.integers(0, min(self.align, (frame.room() - 2) * 4) + 1))
            self.xgem_frame(frame, pli, port=port)
        self.fill_end(frame)

    def frame_to_end(self, frame, left):
        # headers near the payload end: the chain is steered so that `left`
        # words remain for the last frame
        rng = self.rng
        enabled = [t[1] for t in frame.table if t[0] and t[1] != IDLE_PORT] or [self.pool[0]]
        step = self.align // 4
        while frame.room() - left > 400:
            pli = min(self.random_pli(frame, rng.random() < 0.3), (frame.room() - left - 300) * 4)
            self.xgem_frame(frame, pli)
        # short frames for enabled ports close the gap exactly, each with a
        # PLI anywhere within its last padding unit
        while frame.room() - left > 0:
            gap = frame.room() - left
            words = min(gap, int(rng.integers(2, 64)))
            if gap - words == 1:
                words = gap
            words -= words % step
            pli = max(0, (words - 2) * 4 - int(rng.integers(0, self.align)))
            self.xgem_frame(frame, pli, port=int(rng.choice(enabled)))
        if left >= 2:
            # the last frame's padded end is the payload end
            pli = max(0, (left - 2) * 4 - int(rng.integers(0, self.align)))
            self.xgem_frame(frame, pli, port=int(rng.choice(enabled)))
        self.fill_end(frame)

    def end_exact(self, frame):
        self.frame_to_end(frame, 2 + int(self.rng.integers(1, 30)) * (self.align // 4))

    def end_header_only(self, frame):
        # exactly 8 bytes left: one header with PLI 0
        self.frame_to_end(frame, 2)

    def end_remainder(self, frame):
        # 4 bytes left, which XG-PON skips; XGS-PON cannot leave them
        self.frame_to_end(frame, 1 if self.align == 4 else 0)


# model

class Counts:
    NAMES = ["delivered", "errored", "idle", "other", "corrected", "loss_hec", "loss_errored",
             "loss_pli"]

    def __init__(self):
        self.value = dict.fromkeys(self.NAMES, 0)
        self.cases = dict.fromkeys(["cut", "cut, last beat empty", "empty payload",
                                    "ending at the payload end", "header in the last 8 bytes",
                                    "remainder skipped", "PLI past by one byte",
                                    "cut after the PLI bytes"], 0)
        self.residues = set()

    def add(self, name):
        self.value[name] += 1


def walk(frame, plan, counts, table_for):
    """Yield (header position, fields, payload words) of each frame to deliver.

    plan maps a header position to (field, flips) as sent, so the decode
    outcome follows from the number of bit errors: up to two are corrected
    and three are detected by a code of distance six.
    """
    received = frame.received
    end_words = frame.start + received
    step = frame.align // 4
    pos = frame.start
    while frame.payload_end - pos >= 2 and pos + 2 <= end_words:
        table = [(port, omci, key_type) for valid, port, omci, key_type in table_for(pos) if valid]
        i = pos - frame.start
        if frame.errored[i] or frame.errored[i + 1]:
            counts.add("loss_errored")
            return
        if pos not in plan:
            raise AssertionError(f"header at {pos} has no plan")
        field, flips = plan[pos]
        if flips >= 3:
            counts.add("loss_hec")
            return
        if flips:
            counts.add("corrected")
        pli = field >> 37
        data_end = pos + 2 + (pli + 3) // 4
        end = pos + 2 + step * ((pli + frame.align - 1) // frame.align)
        if end > frame.payload_end:
            counts.add("loss_pli")
            if (frame.payload_end - pos - 2) * 4 + 1 == pli:
                counts.cases["PLI past by one byte"] += 1
            return
        if end == frame.payload_end:
            counts.cases["ending at the payload end"] += 1
        if pos + 2 == frame.payload_end:
            counts.cases["header in the last 8 bytes"] += 1
        port = (field >> 19) & 0xFFFF
        if port == IDLE_PORT:
            counts.add("idle")
        else:
            matches = [(omci, key_type) for p, omci, key_type in table if p == port]
            if matches:
                counts.residues.add(pli % 8)
                key_type = 0
                for _, match_key_type in matches:
                    key_type |= match_key_type
                yield pos, field, int(any(omci for omci, _ in matches)), key_type, pli, data_end
            else:
                counts.add("other")
        pos = end
    if frame.payload_end - pos == 1 and end_words == frame.payload_end:
        counts.cases["remainder skipped"] += 1


def expected_beats(frame, plan, counts, lanes, table_for):
    beats = []
    total = frame.start + frame.received
    last_beat_first = frame.start + ((frame.received - 1) // lanes) * lanes
    if empty_last_beat(frame, lanes):
        last_beat_first = total
    for pos, field, omci, key_type, pli, end in walk(frame, plan, counts, table_for):
        user = dict(port=(field >> 19) & 0xFFFF, key=(field >> 35) & 3,
                    options=(field >> 1) & 0x3FFFF, lf=field & 1, omci=omci, key_type=key_type,
                    sfc=frame.sfc, hdr=pos)
        first = pos + 2
        cut = end > total
        words = list(range(first, min(end, total)))
        data = [frame.words[p - frame.start] for p in words]
        errs = [frame.errored[p - frame.start] for p in words]
        chunks = [list(range(k, min(k + lanes, len(words)))) for k in range(0, len(words), lanes)]
        if not cut:
            if pli == 0:
                chunks = [[]]
            tail = pli % 4 or 4
            last_bytes = None
        else:
            contributes = sum(1 for p in words if p >= last_beat_first)
            if contributes == 0 and len(words) % lanes == 0:
                chunks.append([])
        errored = False
        for index, chunk in enumerate(chunks):
            is_last = index == len(chunks) - 1
            value = 0
            for k in range(lanes):
                word = data[chunk[k]] if k < len(chunk) else 0
                value = (value << 32) | word
            errored = errored or any(errs[k] for k in chunk)
            if is_last:
                if cut:
                    nbytes = 4 * len(chunk)
                elif pli == 0:
                    nbytes = 0
                else:
                    nbytes = 4 * (len(chunk) - 1) + tail
                keep = ((1 << nbytes) - 1) << (lanes * 4 - nbytes)
            else:
                keep = (1 << (lanes * 4)) - 1
            mask = 0
            for b in range(lanes * 4):
                if (keep >> b) & 1:
                    mask |= 0xFF << (8 * b)
            beat_errored = errored or (cut and is_last)
            beats.append((value & mask, keep, int(is_last), user, int(beat_errored)))
        counts.add("delivered")
        if beats[-1][4]:
            counts.add("errored")
        if cut:
            counts.cases["cut"] += 1
            counts.cases["cut, last beat empty"] += int(beats[-1][1] == 0)
        elif pli == 0:
            counts.cases["empty payload"] += 1
        if end == total and total < frame.payload_end:
            counts.cases["cut after the PLI bytes"] += 1
    return beats


def empty_last_beat(frame, lanes):
    # only a payload that ends on a full beat can end with a beat keeping nothing
    return frame.extra_empty_beat and frame.received % lanes == 0


def write(out_dir, mode, frames, plans, lanes):
    width = 32 * lanes
    rng = np.random.default_rng(width)
    stim = []
    expect = []
    counts = Counts()
    slot_state = [None] * SLOTS
    cycle = 0

    def idle(count):
        nonlocal cycle
        stim.append(f"I {count}")
        cycle += count

    def set_table(table):
        for slot, entry in enumerate(table):
            if slot_state[slot] != entry:
                stim.append(f"T {slot} {entry[0]} {entry[1]:x} {entry[2]} {entry[3]}")
                slot_state[slot] = entry

    idle(8)
    for frame, plan in zip(frames, plans):
        # between frames the table changes only while no header is on its
        # way to the lookup
        idle(16)
        set_table(frame.table)
        idle(24)
        stim.append(f"F {frame.sfc:x} {frame.bwmap_len:x} {frame.ploams:x}")
        cycle += 1
        idle(int(rng.integers(1, 6)))
        total = frame.received
        beats = (total + lanes - 1) // lanes
        # within a frame a change applies to the headers whose second word
        # came in at most LOOKUP_CYCLES cycles before it
        changes = []
        change_beats = {}
        if rng.random() < 0.6:
            # aim at a header: at full rate the change comes exactly at its
            # lookup or one cycle after it
            headers = [pos for pos in plan
                       if (pos + 1 - frame.start) // lanes + LOOKUP_CYCLES + 1 < beats]
            for pos in rng.choice(headers, size=min(3, len(headers)), replace=False):
                port = (plan[int(pos)][0] >> 19) & 0xFFFF
                beat = (int(pos) + 1 - frame.start) // lanes + LOOKUP_CYCLES
                change_beats[beat + int(rng.integers(0, 2))] = port
        beat_cycle = []
        for b in range(beats):
            if b in change_beats:
                table = list(slot_state)
                slots = [k for k in range(SLOTS) if table[k][1] == change_beats[b]]
                slot = int(rng.choice(slots)) if slots else int(rng.integers(0, SLOTS))
                valid, port, omci, key_type = table[slot]
                if rng.random() < 0.7:
                    valid ^= 1
                else:
                    omci ^= 1
                table[slot] = (valid, port, omci, key_type)
                set_table(table)
                changes.append((cycle, table))
            beat_cycle.append(cycle)
            words = []
            keep = 0
            errs = 0
            for k in range(lanes):
                i = b * lanes + k
                present = i < total
                words.append(frame.words[i] if present else int(rng.integers(0, 1 << 32)))
                keep = (keep << 1) | int(present)
                errs = (errs << 1) | int(present and frame.errored[i])
            data = 0
            for word in words:
                data = (data << 32) | word
            last = int(b == beats - 1 and not empty_last_beat(frame, lanes))
            truncated = int(last and frame.received < frame.length)
            stim.append(f"C {int(b == 0)} {last} {truncated} {frame.start:x} {keep:x} {errs:x} "
                        f"{data:x}")
            cycle += 1
            if not frame.full_rate and rng.random() < 0.25:
                idle(int(rng.integers(1, 4)))
        if empty_last_beat(frame, lanes):
            stim.append(f"C 0 1 1 {frame.start:x} 0 0 {int(rng.integers(0, 1 << 32)):x}")
            cycle += 1

        def table_for(pos, frame=frame, changes=changes, beat_cycle=beat_cycle):
            seen = beat_cycle[(pos + 1 - frame.start) // lanes] + LOOKUP_CYCLES
            table = frame.table
            for when, changed in changes:
                if when <= seen:
                    table = changed
            return table

        for value, keep, last, user, errored in expected_beats(frame, plan, counts, lanes,
                                                               table_for):
            expect.append(f"B {value:x} {keep:x} {last} {user['port']:x} {user['key']:x} "
                          f"{user['options']:x} {user['lf']} {user['omci']} {errored} "
                          f"{user['sfc']:x} {user['hdr']:x} {user['key_type']}")
    stim.append("I 64")
    stim.append("E")
    expect.append("N " + " ".join(str(counts.value[n]) for n in Counts.NAMES))
    with open(os.path.join(out_dir, f"stim_{mode}_w{width}.txt"), "w") as f:
        f.write("\n".join(stim) + "\n")
    with open(os.path.join(out_dir, f"expect_{mode}_w{width}.txt"), "w") as f:
        f.write("\n".join(expect) + "\n")
    return counts


def build(seed, mode):
    gen = Generator(seed, mode)
    rng = gen.rng
    frames = []
    plans = []

    def add(kind, big_header=False, truncate=False, full_rate=False, after_data=False):
        gen.plan = {}
        frame = gen.next_frame(big_header)
        frame.full_rate = full_rate
        frame.received = frame.length
        if truncate:
            frame.received = int(rng.integers(1, min(frame.length, 4000)))
            frame.extra_empty_beat = bool(rng.random() < 0.4)
        frame.budget = frame.received
        getattr(gen, kind)(frame)
        assert len(frame.words) == frame.length
        if truncate and (after_data or rng.random() < 0.9):
            # cut inside the last frame for an enabled port before the budget
            enabled = {port for valid, port, _, _ in frame.table if valid}
            targets = [pos for pos, (field, _) in gen.plan.items()
                       if (field >> 19) & 0xFFFF in enabled and field >> 37
                       and pos - frame.start + 2 < frame.budget]
            if targets:
                pos = max(targets)
                words = (gen.plan[pos][0] >> 37) + 3 >> 2
                if after_data or rng.random() < 0.4:
                    # the cut falls just after the PLI bytes, inside any padding
                    frame.received = pos - frame.start + 2 + words
                else:
                    frame.received = pos - frame.start + int(rng.integers(1, words + 2))
        frames.append(frame)
        plans.append(dict(gen.plan))

    add("frame_mixed")
    add("frame_min", big_header=True, full_rate=True)
    add("frame_hec_fail", big_header=True)
    add("frame_errored", big_header=True)
    add("frame_pli_past", big_header=True)
    add("frame_pli_past", big_header=True, full_rate=True)
    add("pli_past_edge", full_rate=True)
    add("end_exact", big_header=True, full_rate=True)
    add("end_exact")
    add("end_header_only", full_rate=True)
    add("end_remainder", big_header=True)
    add("frame_mixed", truncate=True, after_data=True)
    add("frame_min", big_header=True, truncate=True, full_rate=True, after_data=True)
    for _ in range(24):
        kind = ["frame_mixed", "frame_min", "frame_hec_fail", "frame_errored"][int(rng.integers(0, 4))]
        add(kind, big_header=True, truncate=True, full_rate=bool(rng.random() < 0.5))
    return frames, plans


def check_cases(mode, width, counts):
    """The vectors must reach the cases of the mode's framing rules."""
    wanted = ["ending at the payload end", "header in the last 8 bytes", "PLI past by one byte",
              "cut after the PLI bytes"]
    missing = [name for name in wanted if counts.cases[name] == 0]
    if mode == "xgpon" and counts.cases["remainder skipped"] == 0:
        missing.append("remainder skipped")
    if mode == "xgspon" and counts.cases["remainder skipped"] != 0:
        missing.append("no remainder")
    if len(counts.residues) != 8:
        missing.append(f"PLI residues modulo 8 (seen {sorted(counts.residues)})")
    if missing:
        sys.exit(f"FAIL {mode} w{width}: cases not reached: {', '.join(missing)}")


def main():
    out_dir = sys.argv[1]
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    os.makedirs(out_dir, exist_ok=True)
    for mode in MODES:
        frames, plans = build(seed, mode)
        for lanes in (1, 2):
            width = 32 * lanes
            counts = write(out_dir, mode, frames, plans, lanes)
            print(f"{mode} w{width}: " + ", ".join(f"{k} {v}" for k, v in counts.value.items()))
            print(f"{mode} w{width}: " + ", ".join(f"{k} {v}" for k, v in counts.cases.items()))
            check_cases(mode, width, counts)


if __name__ == "__main__":
    main()
