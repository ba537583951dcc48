#!/usr/bin/env python3
import pathlib
import re
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import strip_assertions  # noqa: E402

# A proof names the RTL files it reads without their ASSERTIONS section as stripped/FILE in its
# [files] list. Those are copied from rtl/ without the section into the build folder, and the
# job file is written there with the paths replaced.
STRIPPED = "stripped/"


def stripped_names(sby_text):
    return re.findall(r"^" + re.escape(STRIPPED) + r"(\S+)\s*$", sby_text, re.M)


def prepare(sby_path, out_dir, overrides=None):
    overrides = overrides or {}
    sby_path = pathlib.Path(sby_path)
    out_dir = pathlib.Path(out_dir)
    rtl_dir = out_dir / "rtl"
    rtl_dir.mkdir(parents=True, exist_ok=True)
    text = sby_path.read_text()
    names = stripped_names(text)
    if not names:
        sys.exit(f"{sby_path}: no {STRIPPED} file in [files]")
    for name in names:
        if name in overrides:
            target = pathlib.Path(overrides[name])
        else:
            source = pathlib.Path("rtl") / name
            target = rtl_dir / name
            target.write_text(strip_assertions.strip(source.read_text(), str(source)))
        text = re.sub(r"^" + re.escape(STRIPPED + name) + r"\s*$", str(target), text, flags=re.M)
    out_sby = out_dir / sby_path.name
    out_sby.write_text(text)
    return out_sby


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: prepare.py PROOF.sby OUT_DIR")
    print(prepare(sys.argv[1], sys.argv[2]))


if __name__ == "__main__":
    main()
