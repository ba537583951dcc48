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
# Loose and tight working points of each ensemble-1 class
CLASS_EFFICIENCY = (0.95, 0.85)

# A leaf size floor keeps the largest leaf within a few times the typical one. Without it a
# near-pure leaf set the leaf scale and the rounding of the other leaves alone moved about
# 0.15% of decisions at the tightest working point.
SETTINGS_A = {
    "n_estimators": 32,
    "max_depth": 5,
    "learning_rate": 0.1,
    "min_samples_leaf": 200,
}

# Each class of ensemble 1 fills half of the bank with model A's settings
SETTINGS_CLASS = {**SETTINGS_A, "n_estimators": bank.NUM_TREES // bank.NUM_CLASSES}

# Ensemble-0 models are one classifier of electron-like candidates against the rest. Ensemble-1
# models are a tau classifier on score 0 and a photon classifier on score 1, both trained on the
# mixed candidates.
#
# Ensemble-1 models learn on the integer features of the feature builder, not on the float
# ones. Their split thresholds then fall halfway between two integers, which is where a rounded
# feature changes a decision. Trained on float features, model D's photon classifier split the
# hadronic sums, then rounded to whole counts, between their rounding points and reached 99.711%
# and 99.691% agreement at working points 2 and 3.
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
    "d": {
        "train_seed": 404,
        "classes": {
            "tau": {**SETTINGS_CLASS, "random_state": 41},
            "photon": {**SETTINGS_CLASS, "random_state": 42},
        },
    },
    # Model D's choices from seeds of its own
    "e": {
        "train_seed": 505,
        "classes": {
            "tau": {**SETTINGS_CLASS, "random_state": 51},
            "photon": {**SETTINGS_CLASS, "random_state": 52},
        },
    },
    # Held out: model D's choices from seeds that no run used before the hadronic sums kept
    # their eighths
    "f": {
        "train_seed": 606,
        "classes": {
            "tau": {**SETTINGS_CLASS, "random_state": 61},
            "photon": {**SETTINGS_CLASS, "random_state": 62},
        },
    },
}

# Score class of each ensemble-1 classifier, in class order
CLASS_KIND = {"tau": candidates.TAU, "photon": candidates.PHOTON}

# Candidate sets, each measured against its own models
SETS = {
    "main": {"eval_seed": 20000, "models": ("a", "b"), "mixed": False},
    "heldout": {"eval_seed": 30000, "models": ("c",), "mixed": False},
    "ens1": {"eval_seed": 40000, "models": ("d",), "mixed": True},
    "ens1-heldout": {"eval_seed": 50000, "models": ("e",), "mixed": True},
    "ens1-f": {"eval_seed": 60000, "models": ("f",), "mixed": True},
}

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")


def raw_scores(session, features):
    name = session.get_inputs()[0].name
    _, scores = session.run(None, {name: features.astype(np.float32)})
    return scores[:, 1].astype(np.float64)


def session_of(model):
    return onnxruntime.InferenceSession(model.SerializeToString(), providers=["CPUExecutionProvider"])


def working_points(scores, signal_mask, efficiencies):
    """Raw-score working points at the given signal efficiencies of the float model."""
    signal = np.sort(scores[signal_mask])
    levels = np.unique(signal)
    wp_raw = []
    for efficiency in efficiencies:
        cut = signal[int(np.floor((1.0 - efficiency) * len(signal)))]
        below = levels[levels < cut]
        # An ensemble gives a finite set of scores. A working point placed on one of them is
        # decided by the leaf rounding, so it goes halfway to the next lower score instead.
        wp_raw.append(float((cut + below[-1]) / 2.0) if below.size else float(cut) - 1.0)
    return wp_raw


def fit(params, features, label, path):
    """Train one classifier, write its ONNX file and return the ONNX model."""
    clf = GradientBoostingClassifier(**params).fit(features, label)
    model = to_onnx(
        clf,
        features[:1].astype(np.float32),
        options={id(clf): {"zipmap": False, "raw_scores": True}},
        target_opset={"": 17, "ai.onnx.ml": 3},
    )
    with open(path, "wb") as out:
        out.write(model.SerializeToString())
    return model


def train(name, out_dir):
    """Bank fields of one model and the ONNX file of each of its score classes, in class order."""
    spec = MODELS[name]
    if "classes" not in spec:
        towers, eta, label = candidates.generate(TRAIN_COUNT, spec["train_seed"])
        features = candidates.features_float(towers, eta)
        onnx_name = f"model_{name}.onnx"
        model = fit(spec["params"], features, label, os.path.join(out_dir, onnx_name))
        scores = raw_scores(session_of(model), features)
        wp_raw = working_points(scores, label == 1, SIGNAL_EFFICIENCY)
        return bank.quantize([(model, wp_raw)]), [onnx_name]

    towers, eta, kind = candidates.generate_mixed(TRAIN_COUNT, spec["train_seed"])
    features = candidates.features_fixed(towers, eta).astype(np.float64)
    parts = []
    onnx_names = []
    for cls, params in spec["classes"].items():
        label = (kind == CLASS_KIND[cls]).astype(np.int64)
        onnx_name = f"model_{name}_{cls}.onnx"
        model = fit(params, features, label, os.path.join(out_dir, onnx_name))
        scores = raw_scores(session_of(model), features)
        parts.append((model, working_points(scores, label == 1, CLASS_EFFICIENCY)))
        onnx_names.append(onnx_name)
    return bank.quantize(parts), onnx_names


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="build/model", help="folder for ONNX files and candidate data")
    parser.add_argument("--set", default="main", choices=sorted(SETS), help="candidate set and its models")
    parser.add_argument("--write-cases", action="store_true", help="rewrite the committed bank images")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    chosen = SETS[args.set]

    # Evaluation candidates, shared by the models of the set
    if chosen["mixed"]:
        towers, eta, label = candidates.generate_mixed(EVAL_COUNT, chosen["eval_seed"])
    else:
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
        fields, onnx_names = train(name, args.out)
        np.savez(os.path.join(args.out, f"bank_{name}.npz"), onnx=np.array(onnx_names), **fields)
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
        scales = ", ".join(f"{v:.3f}" for v in fields["scale"])
        bases = ", ".join(f"{v:+.5f}" for v in fields["base"])
        print(
            f"model {name} (training seed {MODELS[name]['train_seed']}): crc32 {crc:08x}, "
            f"scale {scales} per unit of raw score, base {bases}, padding nodes {pruned}, "
            f"working points {fields['wp'].tolist()} on scores {fields['wp_select'].tolist()}"
        )
    return status


if __name__ == "__main__":
    sys.exit(main())
