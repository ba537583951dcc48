"""Quantization of an ONNX tree ensemble into the model bank image, and its fixed-point evaluation."""

import math
import zlib

import numpy as np
import onnx
from onnx import numpy_helper

NUM_TREES = 32
DEPTH = 5
NODES = (1 << DEPTH) - 1
LEAVES = 1 << DEPTH
NUM_WP = 4
LEAF_MAX = (1 << 11) - 1
WP_MIN = -(1 << 16)
WP_MAX = (1 << 16) - 1
THRESH_NEVER = 0xFFFF
NUM_CLASSES = 2
CLASS_BIT = 20
SELECT_BIT = 17
IMAGE_WORDS = NUM_TREES * NODES + NUM_WP + NUM_TREES * LEAVES

# Word addresses inside the model window
NODE_BASE = 0x000
WP_BASE = 0x3E0
LEAF_BASE = 0x400


# ONNX ENSEMBLE
def read_ensemble(model, num_trees=NUM_TREES):
    """Trees of the TreeEnsembleClassifier node as nested dicts, plus the base score."""
    node = next(n for n in model.graph.node if n.op_type == "TreeEnsembleClassifier")
    attr = {}
    for a in node.attribute:
        if a.type == onnx.AttributeProto.TENSOR:
            attr[a.name] = numpy_helper.to_array(a.t)
        else:
            attr[a.name] = onnx.helper.get_attribute_value(a)
    if "nodes_values" not in attr and "nodes_values_as_tensor" in attr:
        attr["nodes_values"] = attr["nodes_values_as_tensor"]
    tree_ids = np.asarray(attr["nodes_treeids"])
    node_ids = np.asarray(attr["nodes_nodeids"])
    feature_ids = np.asarray(attr["nodes_featureids"])
    values = np.asarray(attr["nodes_values"], dtype=np.float32)
    modes = [m.decode() if isinstance(m, bytes) else m for m in attr["nodes_modes"]]
    true_ids = np.asarray(attr["nodes_truenodeids"])
    false_ids = np.asarray(attr["nodes_falsenodeids"])
    weight_tree = np.asarray(attr["class_treeids"])
    weight_node = np.asarray(attr["class_nodeids"])
    weight_class = np.asarray(attr["class_ids"])
    weights = np.asarray(attr["class_weights"], dtype=np.float32)
    base = np.asarray(attr.get("base_values", [0.0]), dtype=np.float32)

    trees = {}
    for i in range(len(tree_ids)):
        entry = {"mode": modes[i], "feature": int(feature_ids[i]), "threshold": np.float32(values[i])}
        if modes[i] not in ("BRANCH_LEQ", "LEAF"):
            raise ValueError(f"unsupported node mode {modes[i]}")
        entry["true"] = int(true_ids[i])
        entry["false"] = int(false_ids[i])
        entry["value"] = np.float32(0.0)
        trees.setdefault(int(tree_ids[i]), {})[int(node_ids[i])] = entry
    # A binary classifier carries one weight per leaf, for class 1 when two are listed
    classes = set(weight_class.tolist())
    wanted = 1 if 1 in classes else 0
    for i in range(len(weights)):
        if weight_class[i] == wanted:
            trees[int(weight_tree[i])][int(weight_node[i])]["value"] = np.float32(weights[i])
    base_score = float(base[-1])
    if len(trees) != num_trees:
        raise ValueError(f"ensemble has {len(trees)} trees, expected {num_trees}")
    return [trees[t] for t in sorted(trees)], base_score


def pad_tree(tree):
    """Map a tree onto the full depth-5 heap: (feature, threshold or None, sklearn node) per slot."""
    slots = [None] * NODES
    leaves = [None] * LEAVES

    def walk(heap, node_id, depth):
        node = tree[node_id]
        if depth == DEPTH:
            if node["mode"] != "LEAF":
                raise ValueError("tree deeper than the bank allows")
            leaves[heap - NODES] = node["value"]
            return
        if node["mode"] == "LEAF":
            # Padding node never passes, so the leaf is repeated under both children
            slots[heap] = (0, None)
            walk(2 * heap + 1, node_id, depth + 1)
            walk(2 * heap + 2, node_id, depth + 1)
            return
        slots[heap] = (node["feature"], node["threshold"])
        # BRANCH_LEQ: x <= t takes the true branch, which is decision 0
        walk(2 * heap + 1, node["true"], depth + 1)
        walk(2 * heap + 2, node["false"], depth + 1)

    walk(0, 0, 0)
    return slots, leaves


# QUANTIZATION
def quantize(parts):
    """Bank fields from one ONNX ensemble per score class and the raw-score working points of each.

    parts lists (model, working points) in class order. The trees of each class follow those of
    the class before, and the working points are numbered in the same order, each selecting the
    score of its own class. Every class has its own leaf scale and folds its own base score into
    its own working points.
    """
    if not 1 <= len(parts) <= NUM_CLASSES:
        raise ValueError(f"{len(parts)} score classes, the bank holds 1 to {NUM_CLASSES}")
    per_class = NUM_TREES // len(parts)
    feature = np.zeros((NUM_TREES, NODES), dtype=np.int64)
    threshold = np.zeros((NUM_TREES, NODES), dtype=np.int64)
    float_threshold = np.full((NUM_TREES, NODES), np.nan, dtype=np.float32)
    leaf = np.zeros((NUM_TREES, LEAVES), dtype=np.int64)
    tree_class = np.zeros(NUM_TREES, dtype=np.int64)
    wp = []
    wp_select = []
    wp_raw = []
    scales = []
    bases = []

    for cls, (model, class_wp_raw) in enumerate(parts):
        trees, base = read_ensemble(model, per_class)
        padded = [pad_tree(t) for t in trees]
        leaf_peak = max(abs(float(v)) for _, leaves in padded for v in leaves)
        scale = LEAF_MAX / leaf_peak
        for local, (slots, leaves) in enumerate(padded):
            t = cls * per_class + local
            tree_class[t] = cls
            for n, (index, thr) in enumerate(slots):
                feature[t, n] = index
                if thr is None:
                    threshold[t, n] = THRESH_NEVER
                else:
                    float_threshold[t, n] = thr
                    threshold[t, n] = min(max(math.floor(float(thr)), 0), THRESH_NEVER)
            for l, value in enumerate(leaves):
                leaf[t, l] = int(np.rint(float(value) * scale))
        for w in class_wp_raw:
            wp.append(min(max(math.ceil((w - base) * scale), WP_MIN), WP_MAX))
            wp_select.append(cls)
            wp_raw.append(w)
        scales.append(scale)
        bases.append(base)
    if len(wp) != NUM_WP:
        raise ValueError(f"{len(wp)} working points, the bank holds {NUM_WP}")
    return {
        "feature": feature,
        "threshold": threshold,
        "float_threshold": float_threshold,
        "leaf": leaf,
        "wp": np.array(wp, dtype=np.int64),
        "tree_class": tree_class,
        "wp_select": np.array(wp_select, dtype=np.int64),
        "scale": np.array(scales, dtype=np.float64),
        "base": np.array(bases, dtype=np.float64),
        "wp_raw": np.array(wp_raw, dtype=np.float64),
    }


# BANK IMAGE
def image_words(bank):
    """The 2020 words in address order, each as its zero-extended register value."""
    # The class bit is a field of the root node word only
    class_field = np.zeros((NUM_TREES, NODES), dtype=np.int64)
    class_field[:, 0] = bank["tree_class"] << CLASS_BIT
    nodes = (class_field | (bank["feature"] << 16) | bank["threshold"]).reshape(-1)
    wps = (bank["wp"] & ((1 << 17) - 1)) | (bank["wp_select"] << SELECT_BIT)
    leaves = (bank["leaf"] & ((1 << 12) - 1)).reshape(-1)
    words = np.concatenate([nodes, wps, leaves]).astype(np.int64)
    assert len(words) == IMAGE_WORDS
    return words


def image_addresses():
    return np.concatenate(
        [
            NODE_BASE + np.arange(NUM_TREES * NODES),
            WP_BASE + np.arange(NUM_WP),
            LEAF_BASE + np.arange(NUM_TREES * LEAVES),
        ]
    )


def image_crc(words):
    data = b"".join(int(w).to_bytes(4, "little") for w in words)
    return zlib.crc32(data) & 0xFFFFFFFF


def write_hex(path, words, generator):
    crc = image_crc(words)
    with open(path, "w") as out:
        out.write(f"// Generated by {generator}: 2020 bank words in address order, then the CRC-32\n")
        for w in words:
            out.write(f"{int(w):08x}\n")
        out.write(f"{crc:08x}\n")
    return crc


def read_hex(path):
    values = []
    with open(path) as src:
        for line in src:
            line = line.split("//")[0].strip()
            if line:
                values.append(int(line, 16))
    if len(values) != IMAGE_WORDS + 1:
        raise ValueError(f"{path}: {len(values)} words, expected {IMAGE_WORDS + 1}")
    return np.array(values[:-1], dtype=np.int64), values[-1]


def bank_from_words(words):
    nodes = words[: NUM_TREES * NODES].reshape(NUM_TREES, NODES)
    wps = words[NUM_TREES * NODES : NUM_TREES * NODES + NUM_WP]
    leaves = words[NUM_TREES * NODES + NUM_WP :].reshape(NUM_TREES, LEAVES)
    sign12 = np.where(leaves & 0x800, (leaves & 0xFFF) - 0x1000, leaves & 0xFFF)
    sign17 = np.where(wps & 0x10000, (wps & 0x1FFFF) - 0x20000, wps & 0x1FFFF)
    return {
        "feature": (nodes >> 16) & 0xF,
        "threshold": nodes & 0xFFFF,
        "leaf": sign12,
        "wp": sign17,
        "tree_class": (nodes[:, 0] >> CLASS_BIT) & 1,
        "wp_select": (wps >> SELECT_BIT) & 1,
    }


# FIXED-POINT EVALUATION
def evaluate_fixed(bank, features):
    """Both scores and the working-point bits of every candidate, as the tree engines form them.

    Score c is the sum of the leaf values of the trees with class bit c, and working point k
    compares the score its select names.
    """
    count = features.shape[0]
    rows = np.arange(count)
    score = np.zeros((count, NUM_CLASSES), dtype=np.int64)
    for t in range(NUM_TREES):
        heap = np.zeros(count, dtype=np.int64)
        for _ in range(DEPTH):
            index = bank["feature"][t][heap]
            decision = features[rows, index] > bank["threshold"][t][heap]
            heap = 2 * heap + 1 + decision.astype(np.int64)
        score[:, bank["tree_class"][t]] += bank["leaf"][t][heap - NODES]
    passes = np.stack([score[:, bank["wp_select"][k]] >= bank["wp"][k] for k in range(NUM_WP)], axis=1)
    return score, passes


def fixed_decisions(bank, features):
    """Decision bit of every node for every candidate (count, trees, nodes)."""
    index = bank["feature"]
    values = features[:, index]
    return values > bank["threshold"][None]


def float_decisions(bank, features_float32):
    """Decisions of the float model at the real nodes; padding nodes read False."""
    index = bank["feature"]
    values = features_float32[:, index]
    thr = bank["float_threshold"][None]
    with np.errstate(invalid="ignore"):
        return np.where(np.isnan(thr), False, ~(values <= thr))


def float_path(bank, float_dec):
    """Mask of the nodes that the float model visits."""
    count = float_dec.shape[0]
    rows = np.arange(count)
    visited = np.zeros(float_dec.shape, dtype=bool)
    for t in range(NUM_TREES):
        heap = np.zeros(count, dtype=np.int64)
        for _ in range(DEPTH):
            visited[rows, t, heap] = True
            heap = 2 * heap + 1 + float_dec[rows, t, heap].astype(np.int64)
    return visited
