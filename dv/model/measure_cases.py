#!/usr/bin/env python3
# Record and pass-time measurements of the RTL

import argparse
import glob
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import dof_fixed as fx  # noqa: E402

EPE_TARGET = 0.3
FLOAT_TARGET = 0.02
RISE_TARGET = 0.15
BORDER = 8
FLAG_READ_ERR = 0x10
FLAG_OCCLUDED = 0x80
BURST_RECORDS = 32

# L0 pass limit and the conditions it is checked under
PASS_LIMIT = 27000
PASS_LEVELS = 3
PASS_READ_LATENCY = 200
PASS_WREADY = 50
PASS_MEASURE_KIND = 3
PASS_LOG = "pass_times.txt"

# A job with the forward-backward check is held to the pass limit only with every AXI channel
# ready at least this often, and its span average only to the port's peak
CHECK_JOBS = "check_jobs.txt"
CHECK_READY = 70

# AXI traffic of a 1080p job
# The requirements' 3.6 GB/s is the load the port carries while the engine works. It is a budget,
# so lower traffic passes, and the average over the job's span may exceed it by at most 10%. The
# average over a frame period at FRAME_RATE is printed and not checked.
TRAFFIC_LOG = "traffic.txt"
TRAFFIC_BUDGET = 3.96e9
TRAFFIC_PEAK = 6.4e9
FRAME_RATE = 60
CLOCK_HZ = 400e6
BEAT = 16
STATS_BYTES = 128


class Dump:
    """Records of one job as the testbench dumped them, with the bytes ever written."""

    def __init__(self, folder, info):
        self.info = info
        path = os.path.join(folder, info["dump"])
        if not os.path.exists(path):
            raise FileNotFoundError("%s was not written (the case did not run to its end)" % path)
        width = info["width"]
        height = info["height"]
        stride = info["flow_stride"]
        base = info["out"]
        addrs = []
        beats = []
        strobes = []
        with open(path) as handle:
            for line in handle:
                fields = line.split()
                if len(fields) < 2:
                    continue
                addrs.append(int(fields[0], 16))
                beats.append(bytes.fromhex(fields[1].rjust(32, "0"))[::-1])
                strobes.append(int(fields[2], 16) if len(fields) > 2 else 0xFFFF)
        position = {addr: index for index, addr in enumerate(addrs)}
        data = np.frombuffer(b"".join(beats), dtype=np.uint8).reshape(-1, 16)
        strobe = np.array(strobes, dtype=np.int64)
        strobe_bits = ((strobe[:, None] >> np.arange(16)) & 1).astype(bool)
        raw = np.zeros((height, 8 * width), dtype=np.uint8)
        written = np.zeros((height, 8 * width), dtype=bool)
        for y in range(height):
            row = base + y * stride
            first = row & ~0xF
            count = ((row + 8 * width - 1) >> 4) - (first >> 4) + 1
            index = position.get(first)
            if index is None or index + count > len(addrs) or addrs[index + count - 1] != first + 16 * (count - 1):
                raise KeyError("dump %s lacks row %d" % (path, y))
            skip = row - first
            raw[y] = data[index:index + count].reshape(-1)[skip:skip + 8 * width]
            written[y] = strobe_bits[index:index + count].reshape(-1)[skip:skip + 8 * width]
        self.records = raw.reshape(height, width, 8)
        self.written = written.reshape(height, width, 8).all(axis=2)
        u, v, xi, conf, flags = fx.decode_records(raw, width)
        self.u = u
        self.v = v
        self.conf = conf
        self.flags = flags


def tile_of(x, y):
    return x // fx.CORE_W, y // fx.CORE_H


class Measure:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, ok, text):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
        print("%s %s" % ("PASS" if ok else "FAIL", text), flush=True)

    def first_difference(self, name, seen, expected, select=None):
        """Describe the first record where two record arrays differ, or return None."""
        differ = np.any(seen.records != expected, axis=2) | ~seen.written
        if select is not None:
            differ &= select
        if not differ.any():
            return None, 0
        y, x = (int(k[0]) for k in np.nonzero(differ))
        tx, ty = tile_of(x, y)
        text = "%s: %d records differ, first at x %d y %d (tile %d,%d): seen %s%s, expected %s" % (
            name, int(differ.sum()), x, y, tx, ty, bytes(reversed(seen.records[y, x].tobytes())).hex(),
            "" if seen.written[y, x] else " (never written)", bytes(reversed(expected[y, x].tobytes())).hex())
        return text, differ


def load_case(folder):
    with open(os.path.join(folder, "measure.json")) as handle:
        return json.load(handle)


def job_info(folder, spec, case):
    """Folder and job entry of a tag, or of a tag in another case folder."""
    if isinstance(spec, dict):
        other = os.path.join(os.path.dirname(folder.rstrip("/")), spec["case"])
        return other, load_case(other)["jobs"][str(spec["tag"])]
    return folder, case["jobs"][str(spec)]


def model_records(folder, info):
    with np.load(os.path.join(folder, info["model"])) as data:
        return data["records"]


def endpoint_error(folder, info, dump):
    with np.load(os.path.join(folder, info["truth"])) as data:
        flow_u, flow_v = data["flow_u"], data["flow_v"]
        float_u, float_v = data["float_u"], data["float_v"]
    u = dump.u / 32.0
    v = dump.v / 32.0
    inner = (slice(BORDER, info["height"] - BORDER), slice(BORDER, info["width"] - BORDER))
    epe = float(np.hypot(u - flow_u, v - flow_v)[inner].mean())
    to_float = float(np.hypot(u - float_u, v - float_v)[inner].mean())
    return epe, to_float


def measure_case(folder, meter):
    case = load_case(folder)
    name = case["case"]
    epes = {}
    for item in case["items"]:
        kind = item["kind"]
        try:
            if kind == "accuracy":
                source, info = job_info(folder, item["tag"], case)
                dump = Dump(source, info)
                epe, to_float = endpoint_error(source, info, dump)
                epes[item["tag"]] = epe
                text, _ = meter.first_difference("records against the model", dump, model_records(source, info))
                print("MEASURE %s tag %x epe %.4f float %.4f" % (name, item["tag"], epe, to_float))
                if text:
                    print("  note: %s" % text)
                meter.check(epe <= EPE_TARGET, "%s tag %x: mean endpoint error of the RTL %.4f px, target %.2f px"
                            % (name, item["tag"], epe, EPE_TARGET))
                meter.check(to_float <= FLOAT_TARGET, "%s tag %x: mean distance of the RTL to the float64 model "
                            "%.4f px, target %.2f px" % (name, item["tag"], to_float, FLOAT_TARGET))
            elif kind == "robustness":
                for tag in (item["clean"], item["noisy"]):
                    if tag not in epes:
                        source, info = job_info(folder, tag, case)
                        epes[tag] = endpoint_error(source, info, Dump(source, info))[0]
                rise = epes[item["noisy"]] - epes[item["clean"]]
                print("MEASURE %s rise %.4f" % (name, rise))
                meter.check(rise <= RISE_TARGET, "%s: endpoint error rises by %.4f px (%.4f to %.4f), target %.2f px"
                            % (name, rise, epes[item["clean"]], epes[item["noisy"]], RISE_TARGET))
            elif kind == "records":
                source, info = job_info(folder, item["tag"], case)
                dump = Dump(source, info)
                text, _ = meter.first_difference("records against the model", dump, model_records(source, info))
                meter.check(text is None, "%s tag %x: %s" % (name, item["tag"], text or
                                                             "every record written and equal to the model"))
            elif kind == "containment":
                containment(folder, case, item, meter)
            elif kind == "traffic":
                source, info = job_info(folder, item["tag"], case)
                traffic(folder, name, item, info, meter)
            elif kind == "stats_word":
                source, info = job_info(folder, item["tag"], case)
                stats_word(source, name, item, info, meter)
            else:
                meter.check(False, "%s: unknown measurement %s" % (name, kind))
        except (OSError, KeyError) as error:
            meter.check(False, "%s %s: cannot measure: %s" % (name, kind, error))


def containment(folder, case, item, meter):
    name = case["case"]
    error = item["error"]
    faulty_folder, faulty_info = job_info(folder, item["faulty"], case)
    faulty = Dump(faulty_folder, faulty_info)

    # A case without an error-free run is compared with the model only
    clean = None
    if "clean" in item:
        clean_folder, clean_info = job_info(folder, item["clean"], case)
        clean = Dump(clean_folder, clean_info)
    model = model_records(faulty_folder, faulty_info)
    H, W = faulty_info["height"], faulty_info["width"]
    ys, xs = np.mgrid[0:H, 0:W]
    tiles = (ys // fx.CORE_H) * 64 + xs // fx.CORE_W
    label = "%s (%s)" % (name, "no error" if error == "none" else error + " error")

    # Find the tiles the error may touch
    allowed = np.zeros((H, W), dtype=bool)
    if error == "check_read":
        if clean is None:
            meter.check(False, "%s: a check-stream error is measured against an error-free run, and the case names "
                        "none" % label)
            return
        check_read_containment(label, faulty, clean, model, model_records(clean_folder, clean_info), meter)
        return
    if error == "read":
        for tx, ty in faulty_info["read_error_tiles"]:
            allowed |= tiles == ty * 64 + tx
        meter.check(allowed.any(), "%s: the case names its read-error tile" % label)
    elif error == "write" and clean is None:
        meter.check(False, "%s: a write error is measured against an error-free run, and the case names none" % label)
    elif error == "write":
        differ = np.any(faulty.records != clean.records, axis=2) | ~faulty.written
        touched = np.unique(tiles[differ])
        meter.check(len(touched) == 1, "%s: records of %d tile(s) differ from the clean run" % (label, len(touched)))
        if len(touched) == 1:
            allowed = tiles == touched[0]
            ys_bad, xs_bad = np.nonzero(differ)
            one_burst = len(set(ys_bad.tolist())) == 1 and xs_bad.max() - xs_bad.min() < BURST_RECORDS
            meter.check(one_burst and not faulty.written[differ].any(), "%s: %d records of tile %d,%d in row %d, "
                        "columns %d to %d, are unwritten and no other record differs" % (
                            label, int(differ.sum()), touched[0] % 64, touched[0] // 64, ys_bad[0], xs_bad.min(),
                            xs_bad.max()))

    # Compare every other tile with the error-free run, when there is one, and with the model
    others = ~allowed
    references = [("the model", model)]
    if clean is not None:
        references.insert(0, ("the clean run", clean.records))
    for other, expected in references:
        text, _ = meter.first_difference(label + " against " + other, faulty, expected, others)
        where = "outside the error tile " if allowed.any() else ""
        meter.check(text is None, text or "%s: every record %sequals %s" % (label, where, other))
    if clean is not None:
        text, _ = meter.first_difference(label + " clean run against the model", clean,
                                         model_records(clean_folder, clean_info))
        meter.check(text is None, text or "%s: the clean run equals the model" % label)

    # The read-error tile carries conf 0 and READ_ERR on every record
    if error == "read" and allowed.any():
        good = (faulty.conf[allowed] == 0) & ((faulty.flags[allowed] & FLAG_READ_ERR) != 0) & faulty.written[allowed]
        meter.check(bool(good.all()), "%s: %d of %d records of the error tile carry conf 0 and READ_ERR" % (
            label, int(good.sum()), good.size))


def check_read_containment(label, faulty, clean, model, clean_model, meter):
    """Check that a failed check word changes only the records whose check used it, and only their conf and flags."""
    model_flags = model[..., 7].astype(np.int64)
    allowed = (model_flags & FLAG_READ_ERR) != 0
    count = int(allowed.sum())
    meter.check(count > 0, "%s: the model gives %d record(s) the check's read-error outcome" % (label, count))
    if not count:
        return

    # Compare every record with the model, and every other record with the error-free run
    text, _ = meter.first_difference(label + " against the model", faulty, model)
    meter.check(text is None, text or "%s: every record equals the model, the %d that use a failed word included"
                % (label, count))
    text, _ = meter.first_difference(label + " against the clean run", faulty, clean.records, ~allowed)
    meter.check(text is None, text or "%s: every record but the %d that use a failed word equals the clean run"
                % (label, count))

    # The records that use a failed word keep u, v and xi, and carry conf 0 and READ_ERR without OCCLUDED
    same_flow = np.all(faulty.records[..., :6] == clean.records[..., :6], axis=2)
    flags = faulty.flags
    good = (same_flow & (faulty.conf == 0) & ((flags & FLAG_READ_ERR) != 0) & ((flags & FLAG_OCCLUDED) == 0)
            & faulty.written)[allowed]
    meter.check(bool(good.all()), "%s: %d of %d records that use a failed word keep the clean run's u, v and xi and "
                "carry conf 0 and READ_ERR without OCCLUDED" % (label, int(good.sum()), count))
    text, _ = meter.first_difference(label + " clean run against the model", clean, clean_model)
    meter.check(text is None, text or "%s: the clean run equals the model" % label)


def beats(first, end):
    """16-byte beats that the byte range [first, end) touches."""
    return (end + BEAT - 1) // BEAT - first // BEAT


def clamp(value, low, high):
    return max(low, min(high, value))


def traffic_expectation(info):
    """Read and write bytes of one job, worked out from the specification.

    Every padded row of a tile reads the nearest in-frame row over the in-frame columns of the
    window, from the three frames and the mask, so rows above and below the frame are read again.
    The prior is read the same way on every 2^c-th padded row, c being the coarsest level. A job
    with the forward-backward check also reads the prior once more on every in-frame row of the
    window, for every tile. Each row is rounded out to whole beats. Writes cover the in-frame core
    of every tile and the statistics record.
    """
    width, height = info["width"], info["height"]
    pixel_bytes = 2 if info["depth"] == 12 else 1
    step = 1 << (info["levels"] - 1)
    cols = -(-width // fx.CORE_W)
    rows = -(-height // fx.CORE_H)
    padded_w = fx.CORE_W + 2 * fx.HALO
    padded_h = fx.CORE_H + 2 * fx.HALO
    read_beats = 0
    write_beats = 0
    for ty in range(rows):
        for tx in range(cols):
            left = fx.CORE_W * tx - fx.HALO
            top = fx.CORE_H * ty - fx.HALO
            x_lo, x_hi = max(0, left), min(width - 1, left + padded_w - 1)

            # Frames and mask on every padded row
            for r in range(padded_h):
                y = clamp(top + r, 0, height - 1)
                for base in (info["prev"], info["cur"], info["next"]):
                    row = base + y * info["frame_stride"]
                    read_beats += beats(row + x_lo * pixel_bytes, row + (x_hi + 1) * pixel_bytes)
                if info["mask_en"]:
                    row = info["mask"] + y * info["mask_stride"]
                    read_beats += beats(row + x_lo // 8, row + x_hi // 8 + 1)

            # Prior on the padded rows that the coarsest level samples
            if info["prior_en"]:
                for r in range(0, padded_h, step):
                    row = info["prior"] + clamp(top + r, 0, height - 1) * info["flow_stride"]
                    read_beats += beats(row + 8 * x_lo, row + 8 * (x_hi + 1))

            # Check stream on every in-frame row of the window
            if info.get("fb_en"):
                for y in range(max(0, top), min(height, top + padded_h)):
                    row = info["prior"] + y * info["flow_stride"]
                    read_beats += beats(row + 8 * x_lo, row + 8 * (x_hi + 1))

            # Records of the core
            core_x = fx.CORE_W * tx
            core_w = min(fx.CORE_W, width - core_x)
            for y in range(fx.CORE_H * ty, min(height, fx.CORE_H * (ty + 1))):
                row = info["out"] + y * info["flow_stride"]
                write_beats += beats(row + 8 * core_x, row + 8 * (core_x + core_w))
    if info["stats_en"]:
        write_beats += beats(info["stats"], info["stats"] + STATS_BYTES)
    return read_beats * BEAT, write_beats * BEAT


def read_traffic_log(folder, span):
    """Fields of the span's line in the traffic log, as integers."""
    with open(os.path.join(folder, TRAFFIC_LOG)) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) < 2 or fields[0] != "span" or fields[1] != span:
                continue
            if len(fields) % 2:
                raise ValueError("odd field count in %r" % line.strip())
            return {key: int(value) for key, value in zip(fields[2::2], fields[3::2])}
    raise KeyError("no line for span %s in %s" % (span, TRAFFIC_LOG))


def traffic(folder, name, item, info, meter):
    """Check the bytes of one job against the specification and its span average against the budget."""
    try:
        seen = read_traffic_log(folder, item["span"])
        read_bytes, write_bytes, cycles = seen["read_bytes"], seen["write_bytes"], seen["cycles"]
    except (OSError, KeyError, ValueError) as error:
        meter.check(False, "%s traffic: cannot read the traffic log: %s" % (name, error))
        return
    if cycles <= 0:
        meter.check(False, "%s traffic: span %s holds %d cycles" % (name, item["span"], cycles))
        return
    read_expected, write_expected = traffic_expectation(info)
    total = read_bytes + write_bytes
    span_average = total * CLOCK_HZ / cycles
    frame_average = total * FRAME_RATE
    print("MEASURE %s traffic read %d write %d (strobes %d) bytes, expected %d and %d, %d cycles, "
          "%.3f GB/s over the span, %.3f GB/s at %d fps" % (
              name, read_bytes, write_bytes, seen.get("strobe_bytes", -1), read_expected, write_expected, cycles,
              span_average / 1e9, frame_average / 1e9, FRAME_RATE), flush=True)

    # Compare the bytes with the specification's expectation
    for label, measured, expected in (("read", read_bytes, read_expected), ("write", write_bytes, write_expected)):
        meter.check(measured == expected, "%s tag %x: %s bytes %d, expected exactly %d from the specification "
                    "(%+d)" % (name, item["tag"], label, measured, expected, measured - expected))

    # Report the span average of a job with the check, which only the port's peak limits
    if info.get("fb_en"):
        meter.check(span_average < TRAFFIC_PEAK, "%s tag %x: %.3f GB/s over the span with the check (%d bytes in %d "
                    "cycles at %.0f MHz), reported, peak %.1f GB/s" % (name, item["tag"], span_average / 1e9, total,
                                                                     cycles, CLOCK_HZ / 1e6, TRAFFIC_PEAK / 1e9))
        return

    # Check the span average against the budget and the port's peak
    meter.check(span_average <= TRAFFIC_BUDGET and span_average < TRAFFIC_PEAK,
                "%s tag %x: %.3f GB/s over the span (%d bytes in %d cycles at %.0f MHz), budget %.2f GB/s, "
                "peak %.1f GB/s" % (name, item["tag"], span_average / 1e9, total, cycles, CLOCK_HZ / 1e6,
                                    TRAFFIC_BUDGET / 1e9, TRAFFIC_PEAK / 1e9))


def checked_statistics(folder, tag, info):
    """The model's statistics record of a job as the testbench's CHECK file holds it.

    Returns one (value, compared) pair per word, compared being whether every byte of the word
    is under the line's strobe.
    """
    base = info["stats"]
    words = {}
    paths = sorted(glob.glob(os.path.join(folder, "check_%04x_*.txt" % tag)))
    if not paths:
        raise KeyError("no CHECK file of tag %x" % tag)
    for path in paths:
        with open(path) as handle:
            for line in handle:
                fields = line.split()
                if len(fields) != 3:
                    continue
                addr = int(fields[0], 16)
                if not base <= addr < base + STATS_BYTES:
                    continue
                data = bytes.fromhex(fields[1].rjust(32, "0"))[::-1]
                strobe = int(fields[2], 16)
                for lane in range(4):
                    word = (addr - base) // 4 + lane
                    value = int.from_bytes(data[4 * lane:4 * lane + 4], "little")
                    words[word] = (value, (strobe >> (4 * lane)) & 0xF == 0xF)
    return words


def stats_word(folder, name, item, info, meter):
    """Check that a field of the model's statistics record reaches a value the case is written for.

    The testbench compares the whole record with the RTL's (CHECK), so this check shows that the
    rule the case aims at is reached and compared, not that the RTL is right.
    """
    word = item["word"]
    shift = item.get("shift", 0)
    mask = (1 << item.get("bits", 32 - shift)) - 1
    if not info.get("stats_en"):
        meter.check(False, "%s tag %x: the job writes no statistics record" % (name, item["tag"]))
        return
    # A saturating count needs more tiles with the event than the field holds
    if "read_error_tiles" in item:
        tiles = len(info.get("read_error_tiles", []))
        meter.check(tiles >= item["read_error_tiles"], "%s tag %x: %d read-error tiles, at least %d" % (
            name, item["tag"], tiles, item["read_error_tiles"]))

    words = checked_statistics(folder, item["tag"], info)
    if word not in words:
        meter.check(False, "%s tag %x: the CHECK file holds no statistics word %d" % (name, item["tag"], word))
        return
    raw, compared = words[word]
    value = (raw >> shift) & mask
    print("MEASURE %s tag %x stats word %d bits %d:%d %d" % (name, item["tag"], word, shift + mask.bit_length() - 1,
                                                           shift, value), flush=True)
    meter.check(compared and value >= item["least"],
                "%s tag %x: statistics word %d bits %d:%d of the model %d, at least %d, %s" % (
                    name, item["tag"], word, shift + mask.bit_length() - 1, shift, value, item["least"],
                    "compared with the RTL" if compared else "not compared"))


PASS_KEYS = ("tag", "tile", "levels", "level", "kind", "pass", "start", "cycles", "wready", "read_latency",
             "write_beats", "write_stalls", "write_last", "response_held")


def read_pass_log(folder):
    """Passes the testbench logged, as dicts of integers (tile as a tuple)."""
    passes = []
    with open(os.path.join(folder, PASS_LOG)) as handle:
        for line in handle:
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            missing = [key for key in PASS_KEYS if key not in fields[0::2]]
            if len(fields) % 2 or missing:
                raise ValueError("unparsed line in %s: %r" % (PASS_LOG, line.strip()))
            entry = {}
            for key, value in zip(fields[0::2], fields[1::2]):
                if key == "tile":
                    entry[key] = tuple(int(part) for part in value.split(","))
                else:
                    entry[key] = int(value, 16 if key == "tag" else 10)
            passes.append(entry)
    return passes


def expected_level0(folder):
    """L0 passes that the model expects in the scenario's PASSES file, or None when it names none."""
    with open(os.path.join(folder, "scenario.txt")) as handle:
        lines = [line.split() for line in handle]
    names = [fields[1] for fields in lines if len(fields) == 2 and fields[0] == "PASSES"]
    if not names:
        return None
    count = 0
    with open(os.path.join(folder, names[0])) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if len(fields) != 7:
                raise ValueError("unparsed line in %s: %r" % (names[0], line.strip()))
            if int(fields[3]) == 0 and int(fields[4]) != PASS_MEASURE_KIND:
                count += 1
    return count


def check_conditions(folder):
    """Tags of the case's jobs with the check, and the lowest ready duty of any AXI channel in its scenario."""
    tags = set()
    path = os.path.join(folder, CHECK_JOBS)
    if os.path.exists(path):
        with open(path) as handle:
            tags = {int(line, 16) for line in handle if line.strip()}
    duties = []
    with open(os.path.join(folder, "scenario.txt")) as handle:
        for line in handle:
            fields = line.split()
            if fields and fields[0] == "AXI":
                if len(fields) != 8:
                    raise ValueError("unparsed AXI line in scenario.txt: %r" % line.strip())
                duties.extend(int(value) for value in fields[3:])
    return {"tags": tags, "duty": min(duties) if duties else 100}


def outside_promise(entry, conditions=None):
    """Why the limit does not apply to a pass, or an empty string when it does."""
    reasons = []
    if conditions and entry["tag"] in conditions["tags"] and conditions["duty"] < CHECK_READY:
        reasons.append("check job with an AXI channel ready %d%%" % conditions["duty"])
    if entry["levels"] != PASS_LEVELS:
        reasons.append("%d-level job" % entry["levels"])
    if entry["wready"] < PASS_WREADY:
        reasons.append("write-ready %d%%" % entry["wready"])
    if entry["read_latency"] > PASS_READ_LATENCY:
        reasons.append("read latency up to %d" % entry["read_latency"])
    if entry["response_held"]:
        reasons.append("write responses held %d cycles" % entry["response_held"])
    return ", ".join(reasons)


PASS_COLUMNS = ("tag", "tile", "levels", "schedule", "pass", "cycles", "coarse", "since_l0", "wready", "read_latency",
                "write_beats", "write_last", "write_stalls", "held", "limit")


def pass_row(entry, passes, conditions=None):
    """Table row of an L0 pass: its job, tile, schedule and what the bus did while it ran."""
    tile = [p for p in passes if p["tag"] == entry["tag"] and p["tile"] == entry["tile"]
            and p["kind"] != PASS_MEASURE_KIND]
    schedule = "/".join(str(sum(1 for p in tile if p["level"] == level))
                        for level in range(entry["levels"] - 1, -1, -1))
    coarse = sum(p["cycles"] for p in tile if p["level"] > 0 and p["start"] < entry["start"])

    # Time since the last L0 pass ended, which is the head start of the drain before a first pass
    ends = [p["start"] + p["cycles"] for p in passes
            if p["level"] == 0 and p["kind"] != PASS_MEASURE_KIND and p["start"] + p["cycles"] <= entry["start"]]
    since = str(entry["start"] - max(ends)) if ends else "-"
    reason = outside_promise(entry, conditions)
    return ("%x" % entry["tag"], "%d,%d" % entry["tile"], str(entry["levels"]), schedule, str(entry["pass"]),
            str(entry["cycles"]), str(coarse), since, "%d%%" % entry["wready"], str(entry["read_latency"]),
            str(entry["write_beats"]), str(entry["write_last"]), str(entry["write_stalls"]),
            str(entry["response_held"]), "not covered (%s)" % reason if reason else "covered")


def print_table(header, rows):
    widths = [max(len(row[k]) for row in [header] + rows) for k in range(len(header))]
    for row in [header] + rows:
        print("  " + "  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())


def measure_pass_times(folder, name, meter):
    """Report every L0 pass over the limit and check those the specification covers."""
    try:
        passes = read_pass_log(folder)
        conditions = check_conditions(folder)
    except (OSError, ValueError) as error:
        meter.check(False, "%s: cannot read the pass log: %s" % (name, error))
        return
    level0 = [p for p in passes if p["level"] == 0 and p["kind"] != PASS_MEASURE_KIND]

    # Fail a job case that logged no L0 pass where the model expects some
    if not level0:
        try:
            expected = expected_level0(folder)
        except (OSError, ValueError) as error:
            meter.check(False, "%s: cannot read the expected passes: %s" % (name, error))
            return
        if expected:
            meter.check(False, "%s: no L0 pass in the pass log, %d expected by the model" % (name, expected))
        return
    covered = [p for p in level0 if not outside_promise(p, conditions)]
    others = [p for p in level0 if outside_promise(p, conditions)]

    # Report the passes over the limit
    over = [pass_row(p, passes, conditions) for p in level0 if p["cycles"] > PASS_LIMIT]
    if over:
        print("  %s: L0 passes over %d cycles" % (name, PASS_LIMIT))
        print_table(PASS_COLUMNS, over)
    for label, group in (("covered", covered), ("other", others)):
        if group:
            worst = max(group, key=lambda p: p["cycles"])
            print("MEASURE %s l0_pass %s %d longest %d tag %x tile %d,%d levels %d pass %d wready %d" % (
                name, label, len(group), worst["cycles"], worst["tag"], worst["tile"][0], worst["tile"][1],
                worst["levels"], worst["pass"], worst["wready"]))

    # Check the covered passes
    if not covered:
        print("  %s: none of %d L0 passes is covered by the pass limit, so they are reported only"
              % (name, len(level0)))
        return
    failing = [p for p in covered if p["cycles"] > PASS_LIMIT]
    worst = max(covered, key=lambda p: p["cycles"])
    meter.check(not failing, "%s: %d L0 passes of %d-level jobs at write-ready %d%% or more, %d over the limit, "
                "longest %d cycles (tag %x tile %d,%d pass %d), limit %d" % (
                    name, len(covered), PASS_LEVELS, PASS_WREADY, len(failing), worst["cycles"], worst["tag"],
                    worst["tile"][0], worst["tile"][1], worst["pass"], PASS_LIMIT))


def known_cases(path):
    known = set()
    if path and os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    known.add(line.split()[0])
    return known


def is_case(folder):
    return any(os.path.exists(os.path.join(folder, name)) for name in ("measure.json", "scenario.txt"))


def main():
    parser = argparse.ArgumentParser(description="Measure the records and pass times of the RTL in case folders")
    parser.add_argument("folders", nargs="+", help="case folders, or folders of case folders")
    parser.add_argument("--results", help="folder that receives one <case>_measure.result per case")
    parser.add_argument("--known", default="dv/tb/known_issues.txt", help="cases that are measured but not counted")
    args = parser.parse_args()

    # Take every case folder: one with measured records or one the testbench ran
    cases = []
    for target in args.folders:
        if is_case(target):
            cases.append(target)
        else:
            cases.extend(path.rstrip("/") for path in sorted(glob.glob(os.path.join(target, "*", ""))) if is_case(path))
    known = known_cases(args.known)
    total = Measure()
    for folder in cases:
        name = os.path.basename(folder.rstrip("/"))
        meter = Measure()

        # Report a known case that ran, but count nothing from it
        if name in known:
            try:
                read_pass_log(folder)
            except (OSError, ValueError):
                print("KNOWN %s: listed in %s, not run, not measured" % (name, args.known), flush=True)
                continue
            print("KNOWN %s: listed in %s, measured and not counted" % (name, args.known), flush=True)
            if os.path.exists(os.path.join(folder, "scenario.txt")):
                measure_pass_times(folder, name, meter)
            print("KNOWN %s: %d passed, %d failed, not counted" % (name, meter.passed, meter.failed), flush=True)
            continue
        print("measure %s" % name, flush=True)

        # Count a measurement that stops on an error as a failure, so every case leaves its result
        try:
            if os.path.exists(os.path.join(folder, "measure.json")):
                measure_case(folder, meter)
            if os.path.exists(os.path.join(folder, "scenario.txt")):
                measure_pass_times(folder, name, meter)
        except Exception as error:
            meter.check(False, "%s: measurement stopped: %s: %s" % (name, type(error).__name__, error))
        total.passed += meter.passed
        total.failed += meter.failed
        if args.results:
            os.makedirs(args.results, exist_ok=True)
            with open(os.path.join(args.results, name + "_measure.result"), "w") as handle:
                handle.write("%d %d\n" % (meter.passed, meter.failed))
    if not cases:
        print("measure: no case folder in %s" % " ".join(args.folders))
        total.failed += 1
    print("%d passed, %d failed" % (total.passed, total.failed))
    return 1 if total.failed else 0


if __name__ == "__main__":
    sys.exit(main())
