#!/usr/bin/env python3
"""Replay saturation decisions on recorded detection streams and find the best figures.

The streams come from the top-level detection test run with +SAT_DUMP=FILE (and
+SAT_DUMP_NOCUT for uncut on-times). Each decision family is swept over its
thresholds, and for each the best share of knees found within two samples is
reported with false truncations at or below the limit, scored as the test does.

  detect_bound.py check DUMP        replay the present rule against the design's cuts (--fit FIT)
  detect_bound.py bound DUMP...     sweep the decision families
"""

import argparse
import itertools
import sys

import numpy as np

SLOPE_NORM = {4: 10, 5: 20, 6: 35, 7: 56, 8: 84}
CURV_NORM = {4: 4, 5: 14, 6: 56, 7: 84, 8: 168}
MARGIN_WEIGHT = {4: 16, 5: 11, 6: 9, 7: 7, 8: 6}
CURV_WEIGHTS = {
    4: [1, -1, -1, 1],
    5: [2, -1, -2, -1, 2],
    6: [5, -1, -4, -4, -1, 5],
    7: [5, 0, -3, -4, -3, 0, 5],
    8: [7, 1, -3, -5, -5, -3, 1, 7],
}
NONE = -10**9


def slope_weights(m):
    return np.array([2 * k - (m - 1) for k in range(m)])


class Run:
    """Scored cycles of one dump, with their post-blanking samples."""

    def __init__(self, path):
        samples = {}
        pulses = []
        self.header = ""
        with open(path) as handle:
            for line in handle:
                words = line.split()
                if not words:
                    continue
                if words[0] == "H":
                    self.header = line[2:].strip()
                elif words[0] == "S":
                    key = (int(words[1]), int(words[2]))
                    samples.setdefault(key, {})[int(words[3])] = int(words[5])
                elif words[0] == "P":
                    pulses.append([float(w) if "." in w else int(w) for w in words[1:]])
                elif words[0] == "X":
                    raise SystemExit(f"{path}: pulse without a model cycle: {line.strip()}")
        fields = dict(item.split(" ", 1) for item in
                      [" ".join(pair) for pair in zip(self.header.split()[0::2],
                                                      self.header.split()[1::2])])
        self.window = int(fields["window"])
        self.width = int(fields["width"])
        self.cycles = []
        for row in pulses:
            (phase, rise, fall, truncated, cut, in_pulse, confirm, knee, post, useful,
             saturated, isat, cyc, base, expected, ratio, curv_min, persist, margin,
             armed) = row[:20]
            # A pulse whose ramp was saturated before its knee sample is not scored, as in
            # the test. Older dumps lack the two fields and are scored as before.
            band_run, low_saturated = row[20:22] if len(row) >= 22 else (2, 0)
            if knee >= 0:
                scored = knee < 2 or band_run >= 2
            else:
                scored = not low_saturated
            got = samples.get((phase, rise), {})
            count = max(got) + 1 if got else 0
            if any(i not in got for i in range(count)):
                continue
            self.cycles.append(dict(
                x=np.array([got[i] for i in range(count)], dtype=np.int64),
                truncated=truncated, cut=cut, in_pulse=in_pulse, confirm=confirm, knee=knee,
                post=post, useful=useful, base=base, ratio=ratio, curv_min=curv_min,
                persist=persist, margin=margin, armed=armed, scored=scored))
        self.name = path


def sums(x, m):
    """S and Q over the newest min(n + 1, m) samples for every n >= 3, and the size used."""
    count = len(x)
    s = np.zeros(count, dtype=np.int64)
    q = np.zeros(count, dtype=np.int64)
    size = np.zeros(count, dtype=np.int64)
    for n in range(3, count):
        used = min(n + 1, m)
        part = x[n + 1 - used:n + 1]
        s[n] = int(np.dot(slope_weights(used), part))
        q[n] = int(np.dot(CURV_WEIGHTS[used], part))
        size[n] = used
    return s, q, size


def fit_length(window, fit):
    """Longest fit of a cycle: FIT 4 and above caps the window."""
    return window if fit < 4 else min(fit, window)


def present_rule(cycle, window, fit=0):
    """First confirming index of the specified rule, or None."""
    x = cycle["x"]
    s, q, size = sums(x, fit_length(window, fit))
    run = 0
    curv_last = -100
    decisions = 0
    for n in range(3, len(x)):
        m = int(size[n])
        ratio_ok = 256 * s[n] >= (cycle["ratio"] * cycle["base"]
                                  + cycle["margin"] * MARGIN_WEIGHT[m]) * SLOPE_NORM[m]
        curv_ok = 16 * q[n] >= cycle["curv_min"] * CURV_NORM[m]
        decisions += 1
        run = run + 1 if ratio_ok else 0
        if curv_ok:
            curv_last = decisions
        if ratio_ok and run >= cycle["persist"] and \
                decisions - curv_last < cycle["persist"] + window - 1:
            return n
    return None


def check(path, fit):
    run = Run(path)
    agree = differ = 0
    shown = 0
    for cycle in run.cycles:
        if not cycle["armed"]:
            continue
        fire = present_rule(cycle, run.window, fit)
        if cycle["truncated"] and cycle["cut"] == 1 and cycle["in_pulse"]:
            same = fire == cycle["confirm"]
        elif not cycle["truncated"]:
            same = fire is None or fire >= cycle["useful"]
        else:
            continue
        if same:
            agree += 1
        else:
            differ += 1
            if shown < 5:
                shown += 1
                print(f"differs: replay {fire}, design {cycle['confirm']} "
                      f"(truncated {cycle['truncated']}, useful {cycle['useful']}) x {cycle['x']}")
    figures = score_fires(run.cycles, [present_rule(c, run.window, fit) if c["armed"] else None
                                       for c in run.cycles])
    print(f"{path}: {agree} cycles agree with the design, {differ} differ")
    print("replayed: %d/%d within 2 samples (%.2f%%), %d/%d false (%.3f%%)" % figures)
    return 1 if differ else 0


def score_fires(cycles, fires):
    """The test's scoring of one fire index per cycle."""
    eligible = detected = clean = false = 0
    for cycle, fire in zip(cycles, fires):
        if not cycle["scored"]:
            continue
        cut = fire is not None and fire < cycle["useful"]
        knee = cycle["knee"]
        if knee < 0 or (cut and fire < knee):
            clean += 1
            false += cut
            continue
        if knee < 2 or knee + 2 >= cycle["useful"]:
            continue
        eligible += 1
        detected += cut and fire <= knee + 2
    return (detected, eligible, 100.0 * detected / max(eligible, 1), false, clean,
            100.0 * false / max(clean, 1))


# -----------------------------------------------------------------------------
# Sweeps. A family gives, for each cycle and decision sample, a score u[n] such that
# the rule fires at the first n with u[n] >= t; the threshold t is then swept.


class Table:
    """Per-cycle statistics in padded arrays, for one or more runs."""

    def __init__(self, runs, longest):
        cycles = [c for run in runs for c in run.cycles
                  if c["armed"] and c["base"] > 0 and c["scored"]]
        self.count = len(cycles)
        self.length = max(len(c["x"]) for c in cycles)
        self.x = np.zeros((self.count, self.length), dtype=float)
        self.valid = np.zeros((self.count, self.length), dtype=bool)
        self.base = np.array([c["base"] for c in cycles], dtype=float) / 16.0
        self.knee = np.array([c["knee"] for c in cycles])
        self.useful = np.array([c["useful"] for c in cycles])
        for i, c in enumerate(cycles):
            self.x[i, :len(c["x"])] = c["x"]
            self.valid[i, 3:len(c["x"])] = True
        self.longest = longest
        self.slope = {}
        self.curv = {}
        for m in range(4, longest + 1):
            s = np.zeros_like(self.x)
            q = np.zeros_like(self.x)
            margin = np.zeros_like(self.x)
            for n in range(3, self.length):
                used = min(n + 1, m)
                part = self.x[:, n + 1 - used:n + 1]
                s[:, n] = part @ slope_weights(used) / SLOPE_NORM[used]
                q[:, n] = part @ np.array(CURV_WEIGHTS[used]) / CURV_NORM[used]
                margin[:, n] = MARGIN_WEIGHT[used] / 16.0
            self.slope[m] = s
            self.curv[m] = q
            self.slope_margin = margin if m == longest else getattr(self, "slope_margin", None)
            setattr(self, f"margin_{m}", margin)

    def margin(self, m):
        return getattr(self, f"margin_{m}")


def persisted(u, valid, persist):
    """Smallest of the newest persist scores, counted inside the decision samples."""
    u = np.where(valid, u, -np.inf)
    out = u.copy()
    for back in range(1, persist):
        shifted = np.full_like(u, -np.inf)
        shifted[:, back:] = u[:, :-back]
        out = np.minimum(out, shifted)
    return out


def figures_at(table, u, thresholds):
    """Detection within two samples and false-truncation rate at each threshold."""
    length = u.shape[1]
    index = np.arange(length)[None, :]
    u = np.where(index < table.useful[:, None], u, -np.inf)
    knee = table.knee[:, None]
    pre = np.where(index < knee, u, -np.inf).max(axis=1)
    upto = np.where(index <= knee + 2, u, -np.inf).max(axis=1)
    whole = u.max(axis=1)
    has_knee = table.knee >= 0
    no_knee = ~has_knee
    eligible = has_knee & (table.knee >= 2) & (table.knee + 2 < table.useful)

    def at_least(values, t):
        ordered = np.sort(values)
        return len(ordered) - np.searchsorted(ordered, t, side="left")

    # A knee cycle cut before its knee counts as clean and falsely cut. Of the eligible
    # ones, those not cut before the knee count, and are found when pre < t <= upto
    # (upto >= pre because it covers more samples).
    n_pre = at_least(pre[has_knee], thresholds)
    n_clean = no_knee.sum() + n_pre
    n_false = at_least(whole[no_knee], thresholds) + n_pre
    n_counted = eligible.sum() - at_least(pre[eligible], thresholds)
    n_detected = at_least(upto[eligible], thresholds) - at_least(pre[eligible], thresholds)
    return n_detected, n_counted, n_false, n_clean


def best_threshold(table, u, limit=0.001):
    """Best detection within two samples with false truncations at or below limit."""
    finite = u[np.isfinite(u)]
    thresholds = np.unique(np.concatenate([finite, [np.inf]]))
    if len(thresholds) > 20000:
        thresholds = np.unique(np.concatenate([np.quantile(finite, np.linspace(0, 1, 20000)),
                                               [np.inf]]))
    n_detected, n_counted, n_false, n_clean = figures_at(table, u, thresholds)
    rate = n_detected / np.maximum(n_counted, 1)
    ok = n_false / np.maximum(n_clean, 1) <= limit
    if not ok.any():
        return 0.0, np.inf, 0, 0
    pick = np.argmax(np.where(ok, rate, -1.0))
    return rate[pick], thresholds[pick], n_detected[pick], n_counted[pick]


def ratio_score(table, m, margin):
    """Score of the ratio test: (slope - margin * D_m / 16) / B."""
    return (table.slope[m] - margin * table.margin(m)) / table.base[:, None]


def curv_recent(table, m, curv_min, span):
    """Curvature test passed on one of the newest span decision samples."""
    passed = (table.curv[m] >= curv_min) & table.valid
    recent = passed.copy()
    for back in range(1, span):
        shifted = np.zeros_like(passed)
        shifted[:, back:] = passed[:, :-back]
        recent |= shifted
    return recent


def sweep(table, window, report):
    margins = [0.0, 0.5, 1.0, 1.5, 2.0, 2.5, 3.0]
    best = {}

    def keep(name, result, detail):
        rate, threshold, hit, total = result
        if name not in best or rate > best[name][0]:
            best[name] = (rate, threshold, hit, total, detail)

    # Ratio on the slope over the newest m samples, with a margin, persistence and
    # optionally the curvature check
    for m, persist, margin in itertools.product(range(4, window + 1), range(1, 5), margins):
        u = persisted(ratio_score(table, m, margin), table.valid, persist)
        keep(f"ratio, newest {m}" if m < window else "ratio, full window",
             best_threshold(table, u), f"margin {margin}, persist {persist}")
        keep("ratio, any m", best_threshold(table, u), f"m {m}, margin {margin}, persist {persist}")
        for curv_min in [0.0, 0.125, 0.25, 0.5]:
            recent = curv_recent(table, m, curv_min, persist + window - 1)
            keep("ratio and curvature", best_threshold(table, np.where(recent, u, -np.inf)),
                 f"m {m}, margin {margin}, persist {persist}, curvature {curv_min}")

    # Two fits in one decision: the four-sample and the full-window ratio both pass
    for persist, margin in itertools.product(range(1, 3), margins):
        short = ratio_score(table, 4, margin)
        full = ratio_score(table, window, margin)
        for scale in [0.8, 0.9, 1.0, 1.1, 1.2]:
            u = persisted(np.minimum(short, full / scale), table.valid, persist)
            keep("two fits (4 and full)", best_threshold(table, u),
                 f"full threshold x{scale}, margin {margin}, persist {persist}")

    # Slope and curvature in one compare
    for m, persist, margin in itertools.product(range(4, window + 1), range(1, 3), margins):
        for weight in [0.5, 1.0, 2.0, 4.0]:
            u = persisted((table.slope[m] + weight * table.curv[m] - margin * table.margin(m))
                          / table.base[:, None], table.valid, persist)
            keep("slope + curvature in one compare", best_threshold(table, u),
                 f"m {m}, curvature weight {weight}, margin {margin}, persist {persist}")

    for name, (rate, threshold, hit, total, detail) in best.items():
        report(name, rate, threshold, hit, total, detail)
    return best


def settings(runs, window, options):
    """Worst run's figures for every RATIO and SLOPE_MARGIN of one decision rule."""
    fit = options.fit or window
    # The curvature test's recency span follows the window, or the capped fit with --span-fit
    span = fit if options.span_fit else window
    ratios = np.arange(8, 49)
    margins = np.arange(0, 81, 2)
    tables = [Table([run], window) for run in runs]
    if options.ratio:
        for run, table in zip(runs, tables):
            recent = curv_recent(table, fit, options.curv_min / 16.0,
                                 options.persist + span - 1)
            u = persisted(ratio_score(table, fit, options.margin / 16.0), table.valid,
                          options.persist)
            u = np.where(recent, u, -np.inf)
            hit, counted, false, clean = figures_at(table, u, np.array([options.ratio / 16.0]))
            print(f"{run.name}: {hit[0]}/{counted[0]} ({100 * hit[0] / counted[0]:.2f}%) within 2,"
                  f" {false[0]}/{clean[0]} ({100 * false[0] / clean[0]:.3f}%) false")
        return 0
    worst_rate = np.ones((len(margins), len(ratios)))
    worst_false = np.zeros((len(margins), len(ratios)))
    for table in tables:
        recent = curv_recent(table, fit, options.curv_min / 16.0, options.persist + span - 1)
        for i, margin in enumerate(margins):
            u = persisted(ratio_score(table, fit, margin / 16.0), table.valid, options.persist)
            u = np.where(recent, u, -np.inf)
            hit, counted, false, clean = figures_at(table, u, ratios / 16.0)
            worst_rate[i] = np.minimum(worst_rate[i], hit / np.maximum(counted, 1))
            worst_false[i] = np.maximum(worst_false[i], false / np.maximum(clean, 1))
    ok = worst_false <= options.limit
    order = np.argsort(-np.where(ok, worst_rate, -1).ravel())[:8]
    print(f"{len(runs)} runs, window {window}, fit {fit}, CURV_MIN {options.curv_min}, "
          f"PERSIST {options.persist}, curvature span {options.persist + span - 1}")
    for flat in order:
        i, j = divmod(flat, len(ratios))
        print(f"  RATIO 0x{ratios[j]:02x} SLOPE_MARGIN 0x{margins[i]:02x}: worst "
              f"{100 * worst_rate[i, j]:.2f}% within 2, worst false {100 * worst_false[i, j]:.3f}%")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=["check", "bound", "settings"])
    parser.add_argument("--fit", type=int, default=0,
                        help="longest fit (FIT), the window when below 4")
    parser.add_argument("--span-fit", action="store_true",
                        help="settings: curvature recency over PERSIST + fit - 1 samples")
    parser.add_argument("--curv-min", type=int, default=4)
    parser.add_argument("--persist", type=int, default=1)
    parser.add_argument("--ratio", type=lambda text: int(text, 0), default=0,
                        help="settings: report every run at this RATIO and --margin")
    parser.add_argument("--limit", type=float, default=0.001)
    parser.add_argument("--margin", type=lambda text: int(text, 0), default=0x18)
    parser.add_argument("dumps", nargs="+")
    options = parser.parse_args()
    if options.mode == "check":
        return max(check(path, options.fit) for path in options.dumps)

    runs = [Run(path) for path in options.dumps]
    window = runs[0].window
    if options.mode == "settings":
        return settings(runs, window, options)
    table = Table(runs, window)
    print(f"{len(runs)} runs, {table.count} cycles, window {window}")

    def report(name, rate, threshold, hit, total, detail):
        print(f"  {name:34s} {100 * rate:6.2f}% ({hit}/{total}) at ratio {threshold:.3f}, {detail}")

    sweep(table, window, report)
    return 0


if __name__ == "__main__":
    sys.exit(main())
