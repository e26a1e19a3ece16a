# Traces of bit-exact passes under open lines, with line rules replayed on them offline. Outside
# CI: line_study.py collect [--table], then line_study.py evaluate [--scenarios bler,job|table].
import argparse
import math
import subprocess
import sys
import time
import zlib
from multiprocessing import Pool
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
import bler
import ht_code as hc

SEED = 61
CHUNK = 250
COLUMNS = 10
A_SETS = {"design": (40, 60), "job": (39, 57)}
JOB_SIGMA = 0.5
JOB_SCALE = 8.0
DEPTH_SIGMA = 1.0
DEPTH_RNTIS = 3


def scale_of(es_n0_db):
    return round(4 * bler.NOISE_LSBS / bler.sigma_of(es_n0_db)) / 4


# every frame set: name, kind, level, A, Es/N0 of the signal or None, noise sigma, LLR scale,
# RNTI count, frames
def frame_sets(frames, noise_frames):
    sets = []
    for point in bler.POINTS:
        for step in range(-2, 3):
            snr = point.design_db + bler.STEP_DB * step
            sets.append((f"bler_{point.name}_{step}", "signal", point.level, point.a, snr,
                         bler.sigma_of(snr), point.scale, 1, frames))
    for level in hc.LEVELS:
        snr = bler.LEVEL_DESIGN_DB[level]
        for a in A_SETS["design"]:
            if not hc.code_valid(a, level):
                continue
            if not any(p.level == level and p.a == a for p in bler.POINTS):
                sets.append((f"design_{level}_{a}", "signal", level, a, snr, bler.sigma_of(snr),
                             scale_of(snr), 1, frames // 2))
            for count in bler.NOISE_RNTI_COUNTS:
                sets.append((f"dnoise_{level}_{a}_{count}", "noise", level, a, None,
                             bler.sigma_of(snr), scale_of(snr), count, noise_frames // 2))
        for a in A_SETS["job"]:
            if not hc.code_valid(a, level):
                continue
            for drop in (0.0, 1.0):
                snr = -20.0 * math.log10(JOB_SIGMA) - drop
                sets.append((f"job_{level}_{a}_{drop:.0f}", "signal", level, a, snr,
                             bler.sigma_of(snr), JOB_SCALE, 1, frames // 2))
            for count in bler.NOISE_RNTI_COUNTS:
                sets.append((f"jnoise_{level}_{a}_{count}", "noise", level, a, None, JOB_SIGMA,
                             JOB_SCALE, count, noise_frames // 2))
        if hc.code_valid(39, level):
            sets.append((f"anoise_{level}_39_{DEPTH_RNTIS}", "noise", level, 39, None,
                         DEPTH_SIGMA, JOB_SCALE, DEPTH_RNTIS, noise_frames))
    return sets


# signal frames on a common Es/N0 grid from each level's BLER point up, for the table of words
TABLE_SNRS = (-10.0, -8.0, -6.0, -4.0, -2.0, 0.0, 2.0, 4.0)


def table_sets(frames):
    sets = []
    for level in hc.LEVELS:
        for snr in TABLE_SNRS:
            if snr < bler.LEVEL_DESIGN_DB[level] - 0.5:
                continue
            for a in A_SETS["design"]:
                if hc.code_valid(a, level):
                    sets.append((f"table_{level}_{a}_{snr:+.0f}", "signal", level, a, snr,
                                 bler.sigma_of(snr), scale_of(snr), 1, frames))
    return sets


def add_channel_mu(folder, jobs):
    sets = frame_sets(0, 0) + table_sets(0)
    tasks = []
    for path in sorted(folder.glob("*.npz")):
        z = np.load(path)
        if "channel_mu6" in z.files:
            continue
        tasks.append(path)
    with Pool(jobs) as pool:
        pool.map(channel_mu_task, tasks)


def channel_mu_task(path):
    z = dict(np.load(path))
    name = path.stem
    frames = z["found"].shape[0]
    kind, level, a = z["kind"].item(), z["level"].item(), z["a"].item()
    snr = z["snr"].item() if kind == "signal" else None
    mu, mu6 = [], []
    for chunk in range(0, frames, CHUNK):
        q, _, _ = chunk_frames(name, kind, level, a, snr, z["sigma"].item(), z["scale"].item(),
                               z["rntis"].item(), chunk, min(CHUNK, frames - chunk))
        mu.append(channel_mu(q, level))
        mu6.append(channel_mu(q, level, 6))
    z["channel_mu"] = np.concatenate(mu)
    z["channel_mu6"] = np.concatenate(mu6)
    np.savez_compressed(path, **z)


def run_traced(binary, stem, a, level, q, rnti):
    paths = {k: stem.parent / f"{stem.name}.{k}" for k in ("in", "out", "trace")}
    bler.write_candidates(paths["in"], a, level, q, rnti)
    command = [str(binary), f"+IN={paths['in']}", f"+OUT={paths['out']}",
               f"+TRACE={paths['trace']}", f"+LINES={bler.NO_LINES}"]
    run = subprocess.run(command, capture_output=True, text=True)
    if run.returncode != 0 or "TEST bler PASS" not in run.stdout:
        raise RuntimeError(f"{binary} failed on {paths['in']}:\n{run.stdout}{run.stderr}")
    rows = [line.split() for line in paths["out"].read_text().splitlines()]
    fields = len(bler.PASS_FIELDS)
    found = np.array([[int(r[1 + s * fields]) for s in range(2)] for r in rows], dtype=bool)
    rnti_idx = np.array([[int(r[5 + s * fields]) for s in range(2)] for r in rows])
    payload = [[int(r[8 + s * fields], 16) for s in range(2)] for r in rows]
    trace = np.fromstring(paths["trace"].read_text(), sep=" ", dtype=np.int64)
    for path in paths.values():
        path.unlink()
    return found, rnti_idx, payload, trace.reshape(-1, COLUMNS)


def chunk_frames(name, kind, level, a, snr, sigma, scale, count, chunk, frames):
    rng = np.random.default_rng([SEED, zlib.crc32(name.encode()), chunk])
    code = hc.code_params(a, level)
    rnti = rng.integers(1, 1 << hc.RNTI_BITS, (frames, count))
    if kind == "signal":
        encoder = bler.Encoder(a, level)
        payload = rng.integers(0, 2, (frames, a))
        y = bler.qpsk_awgn(encoder(payload, rnti[:, 0]), snr, rng)
        tx = [hc.payload_to_int(row) for row in payload]
    else:
        y = sigma * rng.standard_normal((frames, code.e))
        tx = [None] * frames
    return bler.quantize(y, scale), rnti, tx


# mu from the channel LLRs: sum of |e_k| over E, -32 read as -31, shifted by 7 + log2 L
def channel_mu(q, level, shift=7):
    return np.abs(np.maximum(q, -bler.LLR_HIGH)).sum(axis=1) >> (shift + int(math.log2(level)))


def collect_task(task):
    name, kind, level, a, snr, sigma, scale, count, chunk, frames, binary, work = task
    q, rnti, tx = chunk_frames(name, kind, level, a, snr, sigma, scale, count, chunk, frames)
    found, rnti_idx, decided, trace = run_traced(binary, work / f"{name}_{chunk}", a, level,
                                                 q, rnti)
    right = found & (rnti_idx == 0) & np.array([[d == t for d in row]
                                                for row, t in zip(decided, tx)])
    return name, chunk, found, right, trace, channel_mu(q, level)


def collect(args):
    out = args.out
    work = out / "work"
    work.mkdir(parents=True, exist_ok=True)
    binary = bler.build(out)
    sets = table_sets(args.frames) if args.table else frame_sets(args.frames, args.noise_frames)
    tasks = []
    for name, kind, level, a, snr, sigma, scale, count, frames in sets:
        for chunk in range(0, frames, CHUNK):
            tasks.append((name, kind, level, a, snr, sigma, scale, count, chunk,
                          min(CHUNK, frames - chunk), binary, work))
    parts = {}
    start = time.time()
    with Pool(args.jobs) as pool:
        for done, (name, chunk, found, right, trace, mu) in enumerate(
                pool.imap_unordered(collect_task, tasks), start=1):
            parts.setdefault(name, []).append((chunk, found, right, trace, mu))
            if done % 20 == 0:
                print(f"{done} of {len(tasks)} chunks, {(time.time() - start) / 60:.1f} min",
                      file=sys.stderr, flush=True)
    for name, kind, level, a, snr, sigma, scale, count, frames in sets:
        chunks = sorted(parts[name], key=lambda p: p[0])
        np.savez_compressed(
            out / f"{name}.npz", kind=kind, level=level, a=a, snr=snr if snr else 0.0,
            sigma=sigma, scale=scale, rntis=count,
            found=np.concatenate([c[1] for c in chunks]),
            right=np.concatenate([c[2] for c in chunks]),
            trace=np.concatenate([c[3] for c in chunks]),
            channel_mu=np.concatenate([c[4] for c in chunks]))
    print(f"collected {len(sets)} sets in {(time.time() - start) / 60:.1f} min")


# Passes of every set, check points in rows. A pass is list 2 then list 8 for each frame.
class Traces:
    def __init__(self, folders):
        sets = []
        for path in sorted(p for folder in folders for p in folder.glob("*.npz")):
            z = np.load(path)
            sets.append((path.stem, {k: z[k] for k in z.files}))
        pass_fields = {k: [] for k in ("set", "list8", "k", "n", "mu", "channel_mu", "channel_mu6", "level", "signal", "right",
                                       "right8", "crc", "found")}
        row_fields = {k: [] for k in ("leaf", "info", "metric", "leaves", "frozen", "abs", "min", "crc")}
        self.names = []
        self.meta = []
        row_base = 0
        for index, (name, z) in enumerate(sets):
            trace = z["trace"]
            kind = trace[:, 0]
            start = np.flatnonzero(kind == 0)
            check = kind == 1
            end = trace[kind == 2]
            passes = start.size
            if passes != 2 * z["found"].shape[0] or end.shape[0] != passes:
                sys.exit(f"{name}: trace does not hold two passes a frame")
            owner = np.cumsum(kind == 0) - 1
            rows = trace[check]
            self.names.append(name)
            self.meta.append({k: z[k].item() for k in ("kind", "level", "a", "snr", "sigma",
                                                        "scale", "rntis")})
            pass_fields["set"].append(np.full(passes, index))
            pass_fields["list8"].append(trace[start, 1])
            pass_fields["k"].append(trace[start, 3])
            pass_fields["n"].append(trace[start, 2])
            pass_fields["mu"].append(trace[start, 4])
            pass_fields["channel_mu"].append(np.repeat(z["channel_mu"], 2))
            pass_fields["channel_mu6"].append(np.repeat(z["channel_mu6"], 2))
            pass_fields["level"].append(np.full(passes, z["level"].item()))
            pass_fields["signal"].append(np.full(passes, z["kind"].item() == "signal"))
            pass_fields["right"].append(z["right"].reshape(-1))
            pass_fields["right8"].append(np.repeat(z["right"][:, 1], 2))
            pass_fields["crc"].append(end[:, 2])
            pass_fields["found"].append(end[:, 1])
            row_fields["leaf"].append(rows[:, 1])
            row_fields["info"].append(rows[:, 2])
            row_fields["metric"].append(rows[:, 3])
            row_fields["frozen"].append(rows[:, 5])
            row_fields["abs"].append(rows[:, 6])
            row_fields["min"].append(rows[:, 7])
            row_fields["crc"].append(rows[:, 8])
            row_fields["leaves"].append(rows[:, 9])
            owner_rows = owner[check] + sum(a.size for a in pass_fields["set"][:-1])
            row_fields.setdefault("owner", []).append(owner_rows)
            row_base += rows.shape[0]
        for k, v in pass_fields.items():
            setattr(self, k, np.concatenate(v))
        for k, v in row_fields.items():
            setattr(self, "row_" + k, np.concatenate(v))
        self.right = self.right.astype(bool)
        self.right8 = self.right8.astype(bool)
        self.crc = self.crc.astype(bool)
        self.found = self.found.astype(bool)
        self.signal = self.signal.astype(bool)
        self.starts = np.flatnonzero(np.r_[True, np.diff(self.row_owner) != 0])
        self.ends = np.r_[self.starts[1:], self.row_owner.size] - 1
        if self.starts.size != self.list8.size:
            sys.exit("a pass without a check point")
        self.set_kind = np.array([m["kind"] for m in self.meta])
        self.pass_name = np.array(self.names)[self.set]

    def cumulative(self, feature):
        total = np.cumsum(getattr(self, "row_" + feature), dtype=np.float64)
        before = np.r_[0.0, total][self.starts]
        return total - np.repeat(before, self.ends - self.starts + 1)


# options: feature that raises the line, and whether offset and slope scale with mu
OPTIONS = {
    "a": ("leaves", False),
    "b": ("frozen", False),
    "c": ("abs", False),
    "c-min": ("min", False),
    "d(a)": ("leaves", True),
    "d(b)": ("frozen", True),
    "d(c)": ("abs", True),
    "d(c-min)": ("min", True),
    "d(c) channel mu": ("abs", "channel"),
    "d(c) channel mu6": ("abs", "channel6"),
}
FAMILIES = ("dnoise", "jnoise", "anoise")
FAMILY_TEXT = {"dnoise": "noise at the level's BLER-point scale (make bler)",
               "jnoise": "noise, sigma 0.5, scale 8 (target36 SNR)",
               "anoise": "noise, sigma 1.0, scale 8 (abort_depth)"}
SLOPES = 48
BIG = np.iinfo(np.int64).max
TARGET36_NOISE = {1: 12, 2: 11, 4: 6, 8: 3, 16: 2}
OPEN_SHARE8 = 18858 / 28424


def family(name):
    return name.split("_")[0]


def constraint_set(name):
    # near 1% BLER at every level, and the job's SNR, where no DCI may be lost
    if name.startswith("design_") or (name.startswith("bler_") and name.endswith("_0")):
        return "design"
    if name.startswith("job_") and name.endswith("_0"):
        return "job"
    return "other"


# passes of one selection with their check points renumbered, and one rule's line on them
class View:
    def __init__(self, t, mask, option):
        self.index = np.flatnonzero(mask)
        lengths = (t.ends - t.starts + 1)
        rows = np.repeat(mask, lengths)
        self.lengths = lengths[self.index]
        self.starts = np.r_[0, np.cumsum(self.lengths)[:-1]].astype(np.int64)
        self.ends = self.starts + self.lengths - 1
        self.metric = t.row_metric[rows].astype(np.float64)
        self.info = t.row_info[rows]
        self.leaf = t.row_leaf[rows]
        feature, scaled = OPTIONS[option]
        value = t.row_abs if feature == "abs" else getattr(t, "row_" + feature)
        cum = np.cumsum(value[rows], dtype=np.float64)
        cum -= np.repeat(np.r_[0.0, cum][self.starts], self.lengths)
        source = {"channel": t.channel_mu, "channel6": t.channel_mu6}.get(scaled, t.mu)
        mu = np.repeat(np.maximum(source[self.index], 1).astype(np.float64) / 8.0, self.lengths)
        # offsets in metric units at mu 8, counts scaled the same way
        self.base = mu if scaled else np.ones_like(mu)
        self.cum = cum * mu if scaled and feature in ("leaves", "frozen") else cum
        self.k = t.k[self.index]
        self.crc = t.crc[self.index]

    def needed(self, slope):
        return np.maximum.reduceat((self.metric - slope * self.cum) / self.base, self.starts)

    def first_fire(self, offset, slope):
        fire = self.metric > offset * self.base + slope * self.cum
        first = np.minimum.reduceat(np.where(fire, np.arange(fire.size), BIG), self.starts)
        return np.where(first == BIG, -1, first)

    def end_value(self, slope):
        e = self.ends
        return (self.metric[e] - slope * self.cum[e]) / self.base[e]

    def reached(self, fire):
        # check points decoded, the cycle proxy
        return np.where(fire >= 0, fire, self.ends) - self.starts + 1

    def depth(self, fire):
        fired = fire >= 0
        depth = np.where(fired, self.info[np.maximum(fire, 0)], self.info[self.ends])
        return depth, fired | self.crc, fired


class Study:
    def __init__(self, t, allow):
        self.t = t
        self.allow = allow
        self.frames = np.bincount(t.set, minlength=len(t.names)) // 2
        self.family = np.array([family(n) for n in t.pass_name])
        frame_right8 = t.right8
        self.need = {0: t.signal & (t.list8 == 0) & (t.right | (~t.found & frame_right8)),
                     1: t.signal & (t.list8 == 1) & t.right}
        self.views = {}

    def view(self, option, level, list8, what):
        key = (option, level, list8, what)
        if key not in self.views:
            t = self.t
            at = (t.level == level) & (t.list8 == list8)
            if what == "noise":
                mask = at & ~t.signal
            elif what == "need":
                mask = at & self.need[list8]
            else:
                mask = at
            self.views[key] = View(t, mask, option)
        return self.views[key]

    # least offset that loses at most each set's allowance of the DCIs that open lines find
    def offset_for(self, values, sets):
        low = -np.inf
        for index in np.unique(sets):
            share = self.allow.get(self.t.names[index])
            if share is None:
                continue
            ordered = np.sort(values[sets == index])[::-1]
            allow = int(share * self.frames[index])
            if ordered.size > allow:
                low = max(low, ordered[allow])
        return low + 1e-6

    def noise_depth(self, view, fire):
        depth, aborted, _ = view.depth(fire)
        fam = self.family[view.index]
        return {f: float(np.mean(depth[aborted & (fam == f)] / view.k[aborted & (fam == f)]))
                if np.any(aborted & (fam == f)) else float("nan") for f in FAMILIES}

    def best_word(self, option, level, list8):
        noise = self.view(option, level, list8, "noise")
        need = self.view(option, level, list8, "need")
        sets = self.t.set[need.index]
        ratio = noise.metric[noise.ends] / np.maximum(noise.cum[noise.ends], 1e-9)
        best = None
        for slope in np.linspace(0.0, 1.5 * np.median(ratio), SLOPES):
            offset = self.offset_for(need.needed(slope), sets)
            if not np.isfinite(offset):
                continue
            depths = self.noise_depth(noise, noise.first_fire(offset, slope))
            worst = max(depths.values())
            if best is None or worst < best[0]:
                best = (worst, offset, slope)
        return best[1], best[2]

    # every figure of one set of words: line words per (level, list size), rerun words per level
    def judge(self, option, words, reruns):
        t = self.t
        fired = np.zeros(t.k.size, dtype=bool)
        depth = np.zeros(t.k.size)
        aborted = np.zeros(t.k.size, dtype=bool)
        rerun = np.zeros(t.k.size, dtype=bool)
        reached = np.zeros(t.k.size)
        for level in hc.LEVELS:
            for list8 in (0, 1):
                view = self.view(option, level, list8, "all")
                offset, slope = words[level, list8]
                d, a, f = view.depth(view.first_fire(offset, slope))
                fired[view.index], depth[view.index], aborted[view.index] = f, d, a
                reached[view.index] = view.reached(view.first_fire(offset, slope))
                if list8 == 0:
                    if reruns is None:
                        ok = np.ones(view.index.size, dtype=bool)
                    else:
                        r_offset, r_slope = reruns[level]
                        ok = view.end_value(r_slope) <= r_offset
                    rerun[view.index] = ok & ~f & ~t.found[view.index]
        two = np.arange(0, t.k.size, 2)
        eight = two + 1
        frame = {
            "rerun": rerun[two],
            "adaptive_right": (t.right[two] & ~fired[two]) | (rerun[two] & t.right[eight] &
                                                              ~fired[eight]),
            "adaptive_open": t.right[two] | (~t.found[two] & t.right[eight]),
            "list8_right": t.right[eight] & ~fired[eight],
            "list8_open": t.right[eight],
            "level": t.level[two], "n": t.n[two], "name": t.pass_name[two], "k": t.k[two],
            "depth2": depth[two], "aborted2": aborted[two],
            "depth8": depth[eight], "aborted8": aborted[eight],
            "reached2": reached[two], "reached8": reached[eight],
            "open2": (t.ends - t.starts + 1)[two], "open8": (t.ends - t.starts + 1)[eight],
        }
        return frame

    def summary(self, frame):
        out = {}
        fam = np.array([family(n) for n in frame["name"]])
        role = np.array([constraint_set(n) for n in frame["name"]])
        for level in hc.LEVELS:
            at = frame["level"] == level
            for f in FAMILIES:
                sel = at & (fam == f)
                k = frame["k"][sel]
                a2, a8, r = frame["aborted2"][sel], frame["aborted8"][sel], frame["rerun"][sel]
                d2, d8 = frame["depth2"][sel] / k, frame["depth8"][sel] / k
                count = a2.sum() + (r & a8).sum()
                out[level, f, "adaptive"] = (d2[a2].sum() + d8[r & a8].sum()) / max(count, 1)
                out[level, f, "list8"] = d8[a8].mean() if a8.any() else float("nan")
                out[level, f, "reruns"] = r.mean()
            for what in ("design", "job"):
                sel = at & (role == what)
                out[level, what, "lost_adaptive"] = int(np.sum(frame["adaptive_open"][sel] &
                                                               ~frame["adaptive_right"][sel]))
                out[level, what, "lost_list8"] = int(np.sum(frame["list8_open"][sel] &
                                                            ~frame["list8_right"][sel]))
                out[level, what, "frames"] = int(sel.sum())
        # check points of the target36 noise candidates against open lines, list-8 passes
        # weighted by the share of list-8 reruns in the open job (18,858 of 28,424 cycles)
        work = {"adaptive": 0.0, "list8": 0.0}
        for level, count in TARGET36_NOISE.items():
            sel = (frame["level"] == level) & (fam == "jnoise")
            open_leaves = np.mean(frame["open2"][sel]) + np.mean(frame["open8"][sel])
            two = np.mean(frame["reached2"][sel]) / np.mean(frame["open2"][sel])
            eight = np.mean(frame["reached8"][sel] * frame["rerun"][sel]) / np.mean(
                frame["open8"][sel])
            alone = np.mean(frame["reached8"][sel]) / np.mean(frame["open8"][sel])
            work["adaptive"] += count * (OPEN_SHARE8 * eight + (1 - OPEN_SHARE8) * two)
            work["list8"] += count * alone
        total = sum(TARGET36_NOISE.values())
        out["work", "adaptive"] = work["adaptive"] / total
        out["work", "list8"] = work["list8"] / total
        for point in bler.POINTS:
            for mode in ("adaptive", "list8"):
                rows_open, rows_rule = [], []
                for step in range(-2, 3):
                    sel = frame["name"] == f"bler_{point.name}_{step}"
                    snr = point.design_db + bler.STEP_DB * step
                    n = int(sel.sum())
                    rows_open.append((snr, n, int(n - frame[mode + "_open"][sel].sum())))
                    rows_rule.append((snr, n, int(n - frame[mode + "_right"][sel].sum())))
                x_open, _ = bler.crossing(rows_open)
                x_rule, _ = bler.crossing(rows_rule)
                shift = None if x_open is None or x_rule is None else x_rule - x_open
                out[point.name, mode, "shift"] = shift
                out[point.name, mode, "errors"] = (sum(r[2] for r in rows_open),
                                                   sum(r[2] for r in rows_rule))
        return out

    def best_reruns(self, option, words, same_slope=False, levels=hc.LEVELS):
        t = self.t
        reruns = {}
        for level in levels:
            view = self.view(option, level, 0, "all")
            offset, slope = words[level, 0]
            fired = view.first_fire(offset, slope) >= 0
            eight = view.index + 1
            o8, s8 = words[level, 1]
            view8 = self.view(option, level, 1, "all")
            fired8 = view8.first_fire(o8, s8) >= 0
            # frames that the rerun saves, and noise that it reruns
            save = ~fired & ~t.found[view.index] & t.right[eight] & ~fired8 & t.signal[view.index]
            noise = ~fired & ~t.found[view.index] & ~t.signal[view.index]
            sets = t.set[view.index]
            ends = view.ends
            ratio = view.metric[ends] / np.maximum(view.cum[ends], 1e-9)
            top = 1.5 * np.median(ratio[~t.signal[view.index]])
            best = None
            grid = [slope] if same_slope else np.linspace(0.0, top, SLOPES)
            for r_slope in grid:
                value = view.end_value(r_slope)
                r_offset = self.offset_for(value[save], sets[save])
                if not np.isfinite(r_offset):
                    r_offset = -1e9
                cost = np.sum(noise & (value <= r_offset))
                if best is None or cost < best[0]:
                    best = (cost, r_offset, r_slope)
            reruns[level] = (best[1], best[2])
        return reruns


def word_text(words, reruns):
    parts = []
    for list8 in (0, 1):
        parts.append(f"L{8 if list8 else 2} " + " ".join(
            f"{level}:{words[level, list8][0]:.1f}/{words[level, list8][1]:.4f}"
            for level in hc.LEVELS))
    if reruns:
        parts.append("rerun " + " ".join(f"{level}:{reruns[level][0]:.1f}/{reruns[level][1]:.4f}"
                                         for level in hc.LEVELS))
    return "; ".join(parts)


def report(option, words, reruns, figures):
    lines = [f"option {option}: words (offset/slope) {word_text(words, reruns)}"]
    lines.append("  level  " + "  ".join(f"{f}:adapt/list8/reruns" for f in FAMILIES) +
                 "  lost design adapt/list8 of frames  lost job adapt/list8 of frames")
    for level in hc.LEVELS:
        cells = [f"{100 * figures[level, f, 'adaptive']:5.1f}/{100 * figures[level, f, 'list8']:5.1f}"
                 f"/{100 * figures[level, f, 'reruns']:4.1f}" for f in FAMILIES]
        lost = [f"{figures[level, w, 'lost_adaptive']}/{figures[level, w, 'lost_list8']} of "
                f"{figures[level, w, 'frames']}" for w in ("design", "job")]
        lines.append(f"  {level:5d}  " + "  ".join(f"{c:>24}" for c in cells) + "  " +
                     "  ".join(f"{c:>24}" for c in lost))
    lines.append(f"  target36 noise check points against open lines: adaptive "
                 f"{100 * figures['work', 'adaptive']:.0f}%, list 8 alone "
                 f"{100 * figures['work', 'list8']:.0f}%")
    for point in bler.POINTS:
        cells = []
        for mode in ("adaptive", "list8"):
            shift = figures[point.name, mode, "shift"]
            errors = figures[point.name, mode, "errors"]
            cells.append(f"{mode} shift {'n/a' if shift is None else f'{shift:+.3f}'} dB "
                         f"(errors {errors[0]} -> {errors[1]})")
        lines.append(f"  {point.name}: " + ", ".join(cells))
    return "\n".join(lines)


def set_snr(study, index):
    return study.t.meta[index]["snr"]


# a tenth of the block errors of each constraint set under open lines
def tenth_of_errors(t, names):
    allow = {}
    for index, name in enumerate(t.names):
        if name in names:
            sel = (t.set == index) & (t.list8 == 1)
            allow[name] = 0.1 * np.mean(~t.right[sel])
    return allow


def scenario(t, option, allow, reruns_mode):
    study = Study(t, allow)
    words = {(level, s): study.best_word(option, level, s) for level in hc.LEVELS for s in (0, 1)}
    reruns = None
    if reruns_mode == "own":
        reruns = study.best_reruns(option, words)
    elif reruns_mode == "same":
        reruns = study.best_reruns(option, words, same_slope=True)
    elif reruns_mode == "list8":
        reruns = {level: words[level, 1] for level in hc.LEVELS}
    return study, words, reruns


# one row of words per Es/N0 of the grid: each level's row protects its DCIs from that Es/N0 up,
# and the lowest row of a level everything below it as well
def table(t, args):
    option = args.options.split(",")[0]
    rows = {}
    for level in hc.LEVELS:
        signal = [(index, t.meta[index]["snr"]) for index, name in enumerate(t.names)
                  if t.meta[index]["kind"] == "signal" and t.meta[index]["level"] == level]
        grid = [x for x in TABLE_SNRS if x >= bler.LEVEL_DESIGN_DB[level] - 0.5]
        for row, x in enumerate(grid):
            bottom = -np.inf if row == 0 else x
            names = [t.names[i] for i, snr in signal if bottom <= snr]
            allow = tenth_of_errors(t, names)
            study = Study(t, allow)
            words = {(g, s): study.best_word(option, level, s) if g == level else (1e9, 0.0)
                     for g in hc.LEVELS for s in (0, 1)}
            reruns = study.best_reruns(option, words, same_slope=True, levels=[level])
            reruns.update({g: (1e9, 0.0) for g in hc.LEVELS if g != level})
            figures = study.summary(study.judge(option, words, reruns))
            frame = study.judge(option, words, reruns)
            lost = []
            for name in names:
                sel = frame["name"] == name
                lost.append(f"{name} {np.sum(frame['adaptive_open'][sel] & ~frame['adaptive_right'][sel])}"
                            f"/{np.sum(frame['list8_open'][sel] & ~frame['list8_right'][sel])}"
                            f" of {np.sum(~frame['list8_open'][sel])} errors")
            rows[level, x] = (words, reruns, figures)
            print(f"level {level:2d} from {x:+5.1f} dB: L2 {words[level, 0][0]:.1f}/"
                  f"{words[level, 0][1]:.4f} L8 {words[level, 1][0]:.1f}/{words[level, 1][1]:.4f} "
                  f"rerun {reruns[level][0]:.1f}; noise depth adaptive/list8/reruns " +
                  " ".join(f"{f} {100 * figures[level, f, 'adaptive']:.1f}/"
                           f"{100 * figures[level, f, 'list8']:.1f}/"
                           f"{100 * figures[level, f, 'reruns']:.1f}" for f in FAMILIES) +
                  "; lost adaptive/list8: " + ", ".join(lost), flush=True)

    # the lowest rows, in force at the BLER points, and the defaults, the rows 2 dB above each
    # level's BLER point
    study = Study(t, {})
    for title, pick in (("lowest rows", lambda grid, design: grid[0]),
                        ("defaults", lambda grid, design: next(
                            (x for x in grid if x >= design + 2.0), grid[-1]))):
        words, reruns = {}, {}
        for level in hc.LEVELS:
            grid = [x for x in TABLE_SNRS if x >= bler.LEVEL_DESIGN_DB[level] - 0.5]
            x = pick(grid, bler.LEVEL_DESIGN_DB[level])
            row_words, row_reruns, _ = rows[level, x]
            words[level, 0], words[level, 1] = row_words[level, 0], row_words[level, 1]
            reruns[level] = row_reruns[level]
        print(f"{title}:")
        print(report(option, words, reruns, study.summary(study.judge(option, words, reruns))),
              flush=True)
    return rows


# Es/N0 from which the defaults keep every DCI, 2 dB above each level's BLER point on the grid
THRESHOLDS = {1: 5.0, 2: 2.0, 4: -2.0, 8: -4.0, 16: -8.0}


def word_fields(offset, slope, rerun=None):
    fields = (min(max(round(32 * offset), 0), 0xFFFF), min(max(round(256 * slope), 0), 0xFF))
    if rerun is None:
        return fields
    return fields + (min(max(round(rerun * 32 / 64), 0), 0xFF),)


# defaults and the table row below each level's threshold, with quantized fields replayed
def final(t, option):
    words = {"defaults": {}, "table": {}}
    reruns = {"defaults": {}, "table": {}}
    for level in hc.LEVELS:
        signal = [(i, t.meta[i]["snr"]) for i in range(len(t.names))
                  if t.meta[i]["kind"] == "signal" and t.meta[i]["level"] == level]
        for name, bottom in (("defaults", THRESHOLDS[level]), ("table", -np.inf)):
            allow = tenth_of_errors(t, [t.names[i] for i, snr in signal if snr >= bottom])
            study = Study(t, allow)
            row = {(g, s): study.best_word(option, level, s) if g == level else (1e9, 0.0)
                   for g in hc.LEVELS for s in (0, 1)}
            rerun = study.best_reruns(option, row, same_slope=True, levels=[level])
            words[name][level, 0], words[name][level, 1] = row[level, 0], row[level, 1]
            reruns[name][level] = rerun[level]
    study = Study(t, {})
    for name in ("defaults", "table"):
        fields = {}
        quantized, rerun_q = {}, {}
        for level in hc.LEVELS:
            two = word_fields(*words[name][level, 0], reruns[name][level][0])
            eight = word_fields(*words[name][level, 1])
            fields[level] = (two, eight)
            quantized[level, 0] = (two[0] / 32, two[1] / 256)
            quantized[level, 1] = (eight[0] / 32, eight[1] / 256)
            rerun_q[level] = (two[2] * 64 / 32, two[1] / 256)
        print(f"{name}: fields list 2 (O, S, Or/64), list 8 (O, S): " + "; ".join(
            f"{level}: {fields[level][0]} {fields[level][1]}" for level in hc.LEVELS))
        frame = study.judge(option, quantized, rerun_q)
        print(report(option, quantized, rerun_q, study.summary(frame)), flush=True)
        mix = {16: 4, 8: 6, 4: 8, 2: 12, 1: 18}
        for mode in ("adaptive", "list8"):
            total, count = 0.0, 0.0
            for level, cands in mix.items():
                sel = frame["name"] == f"anoise_{level}_39_3"
                k = frame["k"][sel]
                a8 = frame["aborted8"][sel]
                if mode == "adaptive":
                    a2, r = frame["aborted2"][sel], frame["rerun"][sel]
                    depth = (frame["depth2"][sel] / k * a2).sum() + \
                        (frame["depth8"][sel] / k * (r & a8)).sum()
                    n = a2.sum() + (r & a8).sum()
                else:
                    depth, n = (frame["depth8"][sel] / k * a8).sum(), a8.sum()
                total += cands * depth / sel.sum()
                count += cands * n / sel.sum()
            print(f"  abort_depth job mix, {mode}: {100 * total / count:.1f}%")


def evaluate(args):
    t = Traces([args.out] + ([args.table_out] if args.table_out.exists() else []))
    print(f"{t.list8.size} passes, {t.row_info.size} check points")
    if args.scenarios == "table":
        return table(t, args)
    if args.scenarios == "final":
        return final(t, args.options.split(",")[0])
    at_points = [n for n in t.names if n.startswith("design_") or
                 (n.startswith("bler_") and n.endswith("_0"))]
    job = [n for n in t.names if n.startswith("job_")]
    scenarios = {
        "bler": {**tenth_of_errors(t, at_points), **{n: 0.0 for n in job if n.endswith("_0")}},
        "job": {n: 0.0 for n in job},
    }
    open_words = {(level, s): (1e9, 0.0) for level in hc.LEVELS for s in (0, 1)}
    study = Study(t, {})
    print(report("open", open_words, None, study.summary(study.judge("a", open_words, None))))
    for name in args.scenarios.split(","):
        for option in args.options.split(","):
            for mode in args.reruns.split(","):
                study, words, reruns = scenario(t, option, scenarios[name], mode)
                print(f"scenario {name}, rerun test {mode}")
                print(report(option, words, reruns,
                             study.summary(study.judge(option, words, reruns))), flush=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("step", choices=("collect", "channel-mu", "evaluate"))
    parser.add_argument("--out", default=bler.ROOT / "build" / "line_study", type=Path)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--frames", type=int, default=4000)
    parser.add_argument("--noise-frames", type=int, default=1000)
    parser.add_argument("--options", default=",".join(OPTIONS))
    parser.add_argument("--reruns", default="none", help="none, own, same or list8")
    parser.add_argument("--scenarios", default="bler,job")
    parser.add_argument("--table-out", default=bler.ROOT / "build" / "line_table", type=Path)
    parser.add_argument("--table", action="store_true",
                        help="collect the Es/N0 grid of the table of words")
    args = parser.parse_args()
    if args.step == "collect":
        collect(args)
    elif args.step == "channel-mu":
        for folder in (args.out, args.table_out):
            add_channel_mu(folder, args.jobs)
    else:
        evaluate(args)


if __name__ == "__main__":
    main()
