"""Assemble the glue and unit netlists into one netlist of anf_top"""

import argparse
import re
import sys
from pathlib import Path

MODULE = re.compile(r"^module\s+(\\?\S+?)\s*\(", re.M)
INSTANCE = re.compile(r"^(\s*)(\w+)\s*#\(.*?\)\s*(\\\S+|\w+)\s*\(", re.M | re.S)
CHANNEL_INSTANCE = re.compile(r"g_channel\[(\d+)\]\.u_chan$")


def netlist(work, top):
    path = Path(work) / "results" / "asap7" / top / "base" / "1_2_yosys.v"
    if not path.is_file():
        sys.exit(f"assemble: missing netlist {path}")
    return path.read_text()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--channels", type=int, required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()
    build = Path(args.build)

    # Point each channel at its own netlist and drop parameters from blackboxes
    glue = netlist(build / "glue", "anf_top")
    renamed = set()

    def rewrite(match):
        indent, module, name = match.group(1), match.group(2), match.group(3)
        if module == "anf_chan":
            channel = CHANNEL_INSTANCE.search(name)
            if not channel:
                sys.exit(f"assemble: channel instance {name} has no channel number")
            module = f"anf_chan_ch{channel.group(1)}"
            renamed.add(int(channel.group(1)))
        return f"{indent}{module} {name} ("

    glue = INSTANCE.sub(rewrite, glue)
    if renamed != set(range(args.channels)):
        sys.exit(f"assemble: found channels {sorted(renamed)}, expected {args.channels}")
    parts = [glue]
    print(f"assemble: glue with {len(renamed)} channels")

    # Add the units, and a renamed copy of anf_chan for every channel
    for unit in args.units:
        parts.append(netlist(build / "units" / unit, unit))
        print(f"assemble: {unit}")
    for channel in range(args.channels):
        text = netlist(build / "units" / f"anf_chan_ch{channel}", "anf_chan")
        text, count = MODULE.subn(f"module anf_chan_ch{channel}(", text, count=1)
        if count != 1:
            sys.exit(f"assemble: no module in the netlist of channel {channel}")
        parts.append(text)
        print(f"assemble: anf_chan_ch{channel}")

    # Every module must be defined exactly once
    names = [name for part in parts for name in MODULE.findall(part)]
    repeated = sorted({name for name in names if names.count(name) > 1})
    if repeated:
        sys.exit(f"assemble: modules defined more than once: {' '.join(repeated)}")
    Path(args.out).write_text("\n".join(parts))
    print(f"assemble: {len(names)} modules into {args.out}")


if __name__ == "__main__":
    main()
