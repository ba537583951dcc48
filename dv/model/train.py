#!/usr/bin/env python3
"""Train the test ensembles of one candidate set, export them to ONNX and write their bank images."""

import argparse
import os
import sys

import numpy as np
import onnxruntime
from skl2onnx import to_onnx
from sklearn.ensemble import GradientBoostingClassifier

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import bank  # noqa: E402
import candidates  # noqa: E402

EVAL_COUNT = 100_000
TRAIN_COUNT = 60_000
SIGNAL_EFFICIENCY = (0.98, 0.95, 0.90, 0.80)

# A leaf size floor keeps the largest leaf within a few times the typical one. Without it a
# near-pure leaf set the leaf scale and the rounding of the other leaves alone moved about
# 0.15% of decisions at the tightest working point.
SETTINGS_A = {
    "n_estimators": 32,
    "max_depth": 5,
    "learning_rate": 0.1,
    "min_samples_leaf": 200,
}

MODELS = {
    "a": {
        "train_seed": 101,
        "params": {**SETTINGS_A, "random_state": 1},
    },
    "b": {
        "train_seed": 202,
        "params": {
            "n_estimators": 32,
            "max_depth": 5,
            "max_leaf_nodes": 12,
            "learning_rate": 0.25,
            "subsample": 0.7,
            "min_samples_leaf": 100,
            "random_state": 2,
        },
    },
    # Model A's settings and working-point rule were chosen after a first agreement run, so
    # model C repeats them from seeds no earlier run used, on candidates of a fresh seed.
    "c": {
        "train_seed": 303,
        "params": {**SETTINGS_A, "random_state": 3},
    },
}

# Candidate sets, each measured against its own models
SETS = {
    "main": {"eval_seed": 20000, "models": ("a", "b")},
    "heldout": {"eval_seed": 30000, "models": ("c",)},
}

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")


def raw_scores(session, features):
    name = session.get_inputs()[0].name
    _, scores = session.run(None, {name: features.astype(np.float32)})
    return scores[:, 1].astype(np.float64)


def session_of(model):
    return onnxruntime.InferenceSession(model.SerializeToString(), providers=["CPUExecutionProvider"])


def train(name, out_dir):
    spec = MODELS[name]
    towers, eta, label = candidates.generate(TRAIN_COUNT, spec["train_seed"])
    features = candidates.features_float(towers, eta)
    clf = GradientBoostingClassifier(**spec["params"]).fit(features, label)

    model = to_onnx(
        clf,
        features[:1].astype(np.float32),
        options={id(clf): {"zipmap": False, "raw_scores": True}},
        target_opset={"": 17, "ai.onnx.ml": 3},
    )
    with open(os.path.join(out_dir, f"model_{name}.onnx"), "wb") as out:
        out.write(model.SerializeToString())

    # Working points from the float model on the training signal
    scores = raw_scores(session_of(model), features)
    signal = np.sort(scores[label == 1])
    levels = np.unique(signal)
    wp_raw = []
    for efficiency in SIGNAL_EFFICIENCY:
        cut = signal[int(np.floor((1.0 - efficiency) * len(signal)))]
        below = levels[levels < cut]
        # An ensemble gives a finite set of scores. A working point placed on one of them is
        # decided by the leaf rounding, so it goes halfway to the next lower score instead.
        wp_raw.append(float((cut + below[-1]) / 2.0) if below.size else float(cut) - 1.0)
    return model, bank.quantize(model, wp_raw)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="build/model", help="folder for ONNX files and candidate data")
    parser.add_argument("--set", default="main", choices=sorted(SETS), help="candidate set and its models")
    parser.add_argument("--write-cases", action="store_true", help="rewrite the committed bank images")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    chosen = SETS[args.set]

    # Evaluation candidates, shared by the models of the set
    towers, eta, label = candidates.generate(EVAL_COUNT, chosen["eval_seed"])
    fixed = candidates.features_fixed(towers, eta)
    real = candidates.features_float(towers, eta)
    np.save(os.path.join(args.out, "eval_fixed.npy"), fixed)
    np.save(os.path.join(args.out, "eval_float.npy"), real)
    np.save(os.path.join(args.out, "eval_label.npy"), label)
    with open(os.path.join(args.out, "eval_features.hex"), "w") as out:
        for row in fixed:
            out.write("".join(f"{int(v):04x}" for v in row[::-1]) + "\n")

    status = 0
    print(f"candidate set {args.set}: {EVAL_COUNT} candidates from seed {chosen['eval_seed']}")
    for name in chosen["models"]:
        model, fields = train(name, args.out)
        np.savez(os.path.join(args.out, f"bank_{name}.npz"), **fields)
        words = bank.image_words(fields)
        generator = f"dv/model/train.py --set {args.set} --write-cases"
        case = os.path.normpath(os.path.join(CASES, f"model_bank_{name}.hex"))
        built = os.path.join(args.out, f"model_bank_{name}.hex")
        crc = bank.write_hex(built, words, generator)
        if args.write_cases:
            bank.write_hex(case, words, generator)
        elif os.path.exists(case):
            committed, committed_crc = bank.read_hex(case)
            if not np.array_equal(committed, words) or committed_crc != crc:
                print(f"model {name}: regenerated image differs from {case}")
                status = 1
        else:
            print(f"model {name}: {case} is missing")
            status = 1

        pruned = int((fields["threshold"] == bank.THRESH_NEVER).sum())
        print(
            f"model {name} (training seed {MODELS[name]['train_seed']}): crc32 {crc:08x}, scale {fields['scale']:.3f} per unit of raw score, "
            f"base {fields['base']:+.5f}, padding nodes {pruned}, working points {fields['wp'].tolist()}"
        )
    return status


if __name__ == "__main__":
    sys.exit(main())
