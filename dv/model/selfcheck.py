#!/usr/bin/env python3
"""Checks of the model flow against exact arithmetic and the bank layout."""

import os
import sys
import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import bank  # noqa: E402
import candidates  # noqa: E402

results = {"passed": 0, "failed": 0}


def check(ok, what):
    if ok:
        results["passed"] += 1
    else:
        results["failed"] += 1
        print(f"FAIL: {what}")


def main():
    # Seed table
    table = candidates.RECIP_TABLE
    check(len(table) == 1025 and table[0] == 1 << 20 and table[1024] == 1 << 19, "seed table ends")
    check(int(table.max()) < 1 << 21, "seed table fits 21 bits")

    # RQ against the exactly rounded quotient: every D below 2^17 and random D up to 2^21, each
    # at three numerators
    rng = np.random.default_rng(7)
    dens = np.concatenate([np.arange(1, 1 << 17), rng.integers(1 << 17, 1 << 21, 200_000)])
    for frac in (8, 13, 15):
        for scale in (1, 2, 5):
            nums = np.minimum(dens * scale, (1 << 21) - 1)
            got = candidates.rq(nums, dens, frac)
            quotient, remainder = np.divmod(nums << frac, dens)
            exact = quotient + ((2 * remainder > dens) | ((2 * remainder == dens) & (quotient % 2 == 1)))
            worst = int(np.abs(got - exact).max())
            check(worst <= 1, f"RQ within one LSB of the rounded quotient, f={frac}, N={scale}*D: {worst}")

    # Ratios bounded by one reach exactly 1.0 in Q1.15
    check(int(candidates.rq(np.array([77]), np.array([77]), 15)[0]) == 32768, "RQ(D, D, 15) = 32768")

    # rne on exact halves
    halves = candidates.rne_shift(np.array([4, 12, 20, 5, 11]), np.array([3, 3, 3, 1, 1]))
    check(halves.tolist() == [0, 2, 2, 2, 6], f"rne ties to even: {halves.tolist()}")

    # Fixed and float features agree within the rounding of each format
    towers, eta, _ = candidates.generate(20_000, 5)
    fixed = candidates.features_fixed(towers, eta)
    real = candidates.features_float(towers, eta)
    exact_columns = [i for i in range(candidates.NUM_FEATURES) if i not in candidates.ROUNDED]
    check(exact_columns == [0, 1, 2, 3, 4, 12, 13, 14, 15], f"unrounded features: {exact_columns}")
    check(bool(np.all(fixed[:, exact_columns] == real[:, exact_columns])), "unrounded features identical")
    exact_ties, cast_ties = candidates.ties(real)
    check(not np.any((exact_ties | cast_ties)[:, exact_columns]), "no tie on an unrounded feature")
    spread = np.abs(fixed - real).max(axis=0)
    check(bool(np.all(spread[[5, 6, 7, 10, 11]] <= 1.5)), f"ratios within 1.5 LSB: {spread[[5, 6, 7, 10, 11]]}")
    check(bool(np.all(spread[[8, 9]] <= 4.0)), f"moments within 4 LSB: {spread[[8, 9]]}")

    # Corner windows: saturated towers with h 7, ratio exactly 1.0, moment clamped at zero
    corner = {k: np.zeros((3, 5, 5), dtype=np.int64) for k in ("et", "had", "fine", "quality")}
    corner["et"][0] = 4095
    corner["had"][0] = 7
    corner["et"][1, 2, 2] = 9
    corner["et"][2, :, 2] = 100
    corner["had"][2, 2, 2] = 3
    f = candidates.features_fixed(corner, np.array([10, 10, 10]))
    check(f[0, 2] == 65535 and f[0, 3] == 65535 and f[0, 4] == 65535 and f[0, 1] == 36855, "saturated 5x5 with h 7")
    check(f[1, 3] == 0 and f[1, 4] == 0, "hadronic sums of a tower with h 0")
    check(f[1, 10] == 32768 and f[1, 11] == 32768 and f[1, 5] == 0, "single tower ratios are 1.0")
    check(f[1, 8] == 0 and f[1, 9] == 0, "single tower moments are zero")
    check(f[2, 9] == 0 and f[2, 8] == 16384, f"eta line moments: {f[2, 8]}, {f[2, 9]}")
    check(f[2, 3] == 300 and f[2, 4] == 300, f"hadronic sums in eighths: {f[2, 3]}, {f[2, 4]}")

    # Bank layout
    zero = np.zeros(bank.IMAGE_WORDS, dtype=np.int64)
    check(bank.image_crc(zero) == 0x26AA27F3, "CRC-32 of the all-zero image")
    addresses = bank.image_addresses()
    check(addresses[991] == 991 and addresses[992] == 0x3E0 and addresses[996] == 0x400
          and addresses[-1] == 0x7FF, "image word addresses")
    fields = {
        "feature": np.full((32, 31), 15),
        "threshold": np.full((32, 31), 0xFFFF),
        "leaf": np.tile(np.array([-2048, 2047] * 16), (32, 1)),
        "wp": np.array([-65536, -1, 0, 65535]),
        "tree_class": np.zeros(32, dtype=np.int64),
        "wp_select": np.zeros(4, dtype=np.int64),
    }
    words = bank.image_words(fields)
    back = bank.bank_from_words(words)
    check(all(np.array_equal(back[k], fields[k]) for k in fields), "image round trip of field limits")
    check(words[992] == 0x10000 and words[993] == 0x1FFFF and words[996] == 0x800, "sign fields zero-extended")

    # Padding nodes never pass, so every tree takes leaf 0
    score, passes = bank.evaluate_fixed(back, np.full((4, 16), 65535))
    check(bool(np.all(score[:, 0] == -2048 * 32)), "padding node sends every candidate to leaf 0")
    check(bool(np.all(score[:, 1] == 0)), "score 1 is zero without class bits")
    check(passes[0].tolist() == [True, False, False, False], "working point compare is at or above")

    # Class bits sit on the root node word only, selects on bit 17 of the working-point word
    split = dict(fields)
    split["tree_class"] = np.repeat([0, 1], 16)
    split["wp_select"] = np.array([0, 0, 1, 1])
    split["leaf"] = fields["leaf"].copy()
    split["leaf"][16:, 0] = 2047
    split["wp"] = np.array([-32768, -32767, 32752, 32753])
    split_words = bank.image_words(split)
    roots = np.arange(32) * 31
    check(bool(np.all((split_words[roots] >> 20) == split["tree_class"])), "class bit 20 of each root node word")
    others = np.setdiff1d(np.arange(992), roots)
    check(bool(np.all(split_words[others] >> 20 == 0)), "bit 20 clear on every other node word")
    check(split_words[994] == 0x27FF0 and split_words[995] == 0x27FF1, "select bit 17 above the signed field")
    check(bank.image_crc(split_words) != bank.image_crc(words), "CRC-32 covers the class bits and selects")
    back = bank.bank_from_words(split_words)
    check(all(np.array_equal(back[k], split[k]) for k in split), "image round trip of class bits and selects")
    score, passes = bank.evaluate_fixed(back, np.full((4, 16), 65535))
    check(bool(np.all(score == [-2048 * 16, 2047 * 16])), "each score sums the trees of its own class")
    check(passes[0].tolist() == [True, False, True, False], "working point compares the score it selects")

    # A bank without class bits or selects scores exactly as one sum
    rng = np.random.default_rng(11)
    plain = {
        "feature": rng.integers(0, 16, (32, 31)),
        "threshold": rng.integers(0, 1 << 16, (32, 31)),
        "leaf": rng.integers(-2048, 2048, (32, 32)),
        "wp": rng.integers(-4000, 4000, 4),
        "tree_class": np.zeros(32, dtype=np.int64),
        "wp_select": np.zeros(4, dtype=np.int64),
    }
    inputs = rng.integers(0, 1 << 16, (2000, 16))
    score, passes = bank.evaluate_fixed(plain, inputs)
    single = np.zeros(2000, dtype=np.int64)
    rows = np.arange(2000)
    for t in range(32):
        heap = np.zeros(2000, dtype=np.int64)
        for _ in range(5):
            heap = 2 * heap + 1 + (inputs[rows, plain["feature"][t][heap]] > plain["threshold"][t][heap])
        single += plain["leaf"][t][heap - 31]
    check(bool(np.all(score[:, 0] == single) and np.all(score[:, 1] == 0)), "class-free bank is one score")
    check(bool(np.all(passes == (single[:, None] >= plain["wp"][None]))), "class-free bank passes as one score")

    # Mixed candidates: every population present and every feature inside 16 bits
    towers, eta, kind = candidates.generate_mixed(20_000, 9)
    counts = np.bincount(kind, minlength=3)
    check(bool(np.all(counts > 4000)), f"mixed set populations: {counts.tolist()}")
    mixed = candidates.features_fixed(towers, eta)
    check(mixed.shape == (20_000, 16), "mixed set features")

    print(f"{results['passed']} passed, {results['failed']} failed")
    return 1 if results["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
