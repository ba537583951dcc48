#!/usr/bin/env python3
"""Decision agreement of the fixed-point ensemble with onnxruntime on float features."""

import argparse
import os
import sys

import numpy as np
import onnx
import onnxruntime

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import bank  # noqa: E402
import candidates  # noqa: E402

TARGET = 0.999
FEATURE_NAMES = (
    "seed ET",
    "3x3 ET",
    "5x5 ET",
    "3x3 had ET",
    "5x5 had ET",
    "isolation",
    "3x3 had frac",
    "5x5 had frac",
    "eta moment",
    "phi moment",
    "3x3/5x5",
    "seed/3x3",
    "2x2 max",
    "eta ring",
    "fine grain",
    "quality",
)


RATIOS = (5, 6, 7, 10, 11)
MOMENTS = (8, 9)


def flip_cause(feature, real, real32, fixed, threshold):
    """Which step of the feature quantization moved one node decision."""
    if (real > threshold) != (real32 > threshold):
        return "float32 cast"
    if feature in MOMENTS and (fixed == 0 or real == 0.0):
        return "moment clamp at 0"
    if fixed == bank.THRESH_NEVER or real >= bank.THRESH_NEVER:
        return "clamp at 65535"
    if feature in RATIOS:
        return "ratio rounding"
    if feature in MOMENTS:
        return "moment rounding"
    return "integer threshold"


def read_scores(path, count):
    """Harness output: index, both signed scores, working-point bits in hex, one candidate a line."""
    score = np.full((count, bank.NUM_CLASSES), np.iinfo(np.int64).min, dtype=np.int64)
    passes = np.zeros((count, bank.NUM_WP), dtype=bool)
    seen = np.zeros(count, dtype=bool)
    with open(path) as src:
        for number, line in enumerate(src, 1):
            parts = line.split()
            if len(parts) != 2 + bank.NUM_CLASSES:
                raise ValueError(f"{path}:{number}: cannot parse '{line.rstrip()}'")
            index, bits = int(parts[0]), int(parts[-1], 16)
            if not 0 <= index < count or seen[index]:
                raise ValueError(f"{path}:{number}: index {index} out of range or repeated")
            seen[index] = True
            score[index] = [int(v) for v in parts[1:-1]]
            passes[index] = [(bits >> k) & 1 == 1 for k in range(bank.NUM_WP)]
    if not seen.all():
        raise ValueError(f"{path}: {int((~seen).sum())} candidates have no result")
    return score, passes


def float_reference(models, features32):
    """Float bank fields and the raw score of each class from the ONNX graphs, padded as the image."""
    per_class = bank.NUM_TREES // len(models)
    float_threshold = np.full((bank.NUM_TREES, bank.NODES), np.nan, dtype=np.float32)
    float_feature = np.zeros((bank.NUM_TREES, bank.NODES), dtype=np.int64)
    float_leaf = np.zeros((bank.NUM_TREES, bank.LEAVES), dtype=np.float64)
    tree_class = np.zeros(bank.NUM_TREES, dtype=np.int64)
    bases = []
    for cls, model in enumerate(models):
        trees, base = bank.read_ensemble(model, per_class)
        bases.append(base)
        for local, tree in enumerate(trees):
            t = cls * per_class + local
            tree_class[t] = cls
            slots, leaves = bank.pad_tree(tree)
            for n, (index, thr) in enumerate(slots):
                float_feature[t, n] = index
                if thr is not None:
                    float_threshold[t, n] = thr
            float_leaf[t] = [float(v) for v in leaves]
    fields = {"feature": float_feature, "float_threshold": float_threshold, "tree_class": tree_class}
    decisions = bank.float_decisions(fields, features32)
    count = features32.shape[0]
    rows = np.arange(count)
    score = np.tile(np.asarray(bases, dtype=np.float64), (count, 1))
    for t in range(bank.NUM_TREES):
        heap = np.zeros(count, dtype=np.int64)
        for _ in range(bank.DEPTH):
            heap = 2 * heap + 1 + decisions[rows, t, heap].astype(np.int64)
        score[:, tree_class[t]] += float_leaf[t][heap - bank.NODES]
    return fields, decisions, score


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", default="build/model", help="folder written by the model flow")
    parser.add_argument("--model", required=True, help="model letter, a to e")
    parser.add_argument("--image", required=True, help="bank image that the fixed-point side ran")
    parser.add_argument("--scores", help="RTL results; without it the Python fixed-point evaluation stands in")
    parser.add_argument("--limit", type=int, default=0, help="candidates to use, 0 for all")
    args = parser.parse_args()

    fields = np.load(os.path.join(args.data, f"bank_{args.model}.npz"))
    models = [onnx.load(os.path.join(args.data, str(name))) for name in fields["onnx"]]
    wp_raw = fields["wp_raw"]
    fixed = np.load(os.path.join(args.data, "eval_fixed.npy"))
    real = np.load(os.path.join(args.data, "eval_float.npy"))
    if args.limit:
        fixed, real = fixed[: args.limit], real[: args.limit]
    count = fixed.shape[0]
    real32 = real.astype(np.float32)
    failures = []
    checks = 0

    words, crc = bank.read_hex(args.image)
    checks += 1
    if bank.image_crc(words) != crc:
        failures.append("image CRC-32 does not match its last line")
    image = bank.bank_from_words(words)
    select = image["wp_select"]
    checks += 1
    if not (np.array_equal(image["tree_class"], fields["tree_class"]) and np.array_equal(select, fields["wp_select"])):
        failures.append("class bits or working-point selects of the image differ from the model flow's")

    # Fixed-point side
    expect_score, expect_pass = bank.evaluate_fixed(image, fixed)
    if args.scores:
        checks += 1
        score, passes = read_scores(args.scores, count)
        wrong = np.flatnonzero(np.any(score != expect_score, axis=1) | np.any(passes != expect_pass, axis=1))
        for i in wrong[:20]:
            print(
                f"MISMATCH candidate {i}: RTL scores {score[i].tolist()} bits {passes[i].astype(int).tolist()}, "
                f"reference {expect_score[i].tolist()} bits {expect_pass[i].astype(int).tolist()}"
            )
        if wrong.size:
            failures.append(f"{wrong.size} RTL results differ from the fixed-point reference")
        source = "RTL"
    else:
        score, passes = expect_score, expect_pass
        source = "Python fixed-point evaluation"

    # Float side
    onnx_raw = np.zeros((count, len(models)), dtype=np.float64)
    for cls, model in enumerate(models):
        session = onnxruntime.InferenceSession(model.SerializeToString(), providers=["CPUExecutionProvider"])
        _, probabilities = session.run(None, {session.get_inputs()[0].name: real32})
        onnx_raw[:, cls] = probabilities[:, 1].astype(np.float64)
    float_fields, float_dec, rebuilt = float_reference(models, real32)
    rebuilt_error = np.max(np.abs(rebuilt - onnx_raw))
    checks += 1
    if rebuilt_error > 1e-3:
        failures.append(f"padded float trees differ from onnxruntime by {rebuilt_error:.2e}")
    onnx_pass = np.stack([onnx_raw[:, select[k]] >= wp_raw[k] for k in range(bank.NUM_WP)], axis=1)

    # Node-level flips
    fixed_dec = bank.fixed_decisions(image, fixed)
    real_node = ~np.isnan(float_fields["float_threshold"])[None]
    flipped = (fixed_dec != float_dec) & real_node
    on_path = bank.float_path(float_fields, float_dec)
    feature_of = np.broadcast_to(image["feature"][None], flipped.shape)
    print(f"Decision agreement, model {args.model}, {count} candidates, fixed point from the {source}")
    print(f"node decisions compared: {int(real_node.sum()) * count}")
    # Rounding ties per feature
    exact_ties, cast_ties = candidates.ties(real)
    print("rounding ties per feature (float64 value on a tie / put on a tie by the float32 cast / either")
    print("one on a split threshold of this model):")
    for f in range(len(FEATURE_NAMES)):
        thresholds = float_fields["float_threshold"][(float_fields["feature"] == f) & real_node[0]]
        tied = exact_ties[:, f] | cast_ties[:, f]
        on_split = int(np.isin(real32[tied, f], thresholds).sum())
        rule = "rounded" if f in candidates.ROUNDED else "exact"
        print(
            f"  feature {f:2d} {FEATURE_NAMES[f]:<13} {rule:<7} {int(exact_ties[:, f].sum()):6d} / "
            f"{int(cast_ties[:, f].sum()):6d} / {on_split}"
        )
    exact_columns = [f for f in range(len(FEATURE_NAMES)) if f not in candidates.ROUNDED]
    checks += 1
    if np.any((exact_ties | cast_ties)[:, exact_columns]) or np.any(fixed[:, exact_columns] != real[:, exact_columns]):
        failures.append("an unrounded feature differs from its float value or lies on a tie")

    print("node flips per feature (all real nodes / on the float path):")
    for f in range(len(FEATURE_NAMES)):
        total = int((flipped & (feature_of == f)).sum())
        path = int((flipped & on_path & (feature_of == f)).sum())
        if total:
            print(f"  feature {f:2d} {FEATURE_NAMES[f]:<13} {total:8d} / {path}")
    print(f"  all                    {int(flipped.sum()):8d} / {int((flipped & on_path).sum())}")

    # Working points
    causes = {}
    for k in range(bank.NUM_WP):
        cls = int(select[k])
        # Only the trees of the score that the working point selects can move its decision
        in_class = (image["tree_class"] == cls)[:, None]
        differ = np.flatnonzero(passes[:, k] != onnx_pass[:, k])
        agreement = 1.0 - differ.size / count
        for i in differ:
            path_flips = list(zip(*np.nonzero(flipped[i] & on_path[i] & in_class)))
            parts = []
            for t, n in path_flips:
                f = int(image["feature"][t, n])
                thr = float(float_fields["float_threshold"][t, n])
                cause = flip_cause(f, real[i, f], float(real32[i, f]), int(fixed[i, f]), np.float32(thr))
                entry = causes.setdefault((f, cause), [0, 0.0])
                entry[0] += 1
                entry[1] = max(entry[1], abs(real[i, f] - thr))
                parts.append(
                    f"t{t}n{n} f{f} float {real[i, f]:.3f} fixed {int(fixed[i, f])} vs {thr:.3f} "
                    f"({int(image['threshold'][t, n])}), {cause}"
                )
            if not path_flips:
                entry = causes.setdefault((-1, "no node flip, leaf and working-point rounding"), [0, 0.0])
                entry[0] += 1
            detail = "; ".join(parts)
            print(
                f"  wp{k} candidate {i}: fixed {'pass' if passes[i, k] else 'fail'}, onnx "
                f"{'pass' if onnx_pass[i, k] else 'fail'}, raw {onnx_raw[i, cls]:+.6f} - wp {wp_raw[k]:+.6f} = "
                f"{onnx_raw[i, cls] - wp_raw[k]:+.6f}, score{cls} {score[i, cls]} - {int(image['wp'][k])} = "
                f"{score[i, cls] - int(image['wp'][k]):+d}, node flips [{detail}]"
            )
        checks += 1
        verdict = "meets" if agreement >= TARGET else "MISSES"
        print(
            f"wp{k} (score {cls}): {count - differ.size}/{count} agree = {100 * agreement:.3f}% "
            f"({differ.size} disagree), {verdict} the 99.9% target"
        )
        if agreement < TARGET:
            failures.append(f"working point {k} agreement {100 * agreement:.3f}% below 99.9%")

    print("node flips on the float path of the disagreements, by feature and cause (worst distance of")
    print("the float feature from the float threshold, in feature LSB):")
    for (f, cause), (number, worst) in sorted(causes.items()):
        name = FEATURE_NAMES[f] if f >= 0 else "-"
        print(f"  {name:<13} {cause:<46} {number:6d}   {worst:8.3f}")
    if not causes:
        print("  none")

    for text in failures:
        print(f"FAIL: {text}")
    print(f"{checks - len(failures)} passed, {len(failures)} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
