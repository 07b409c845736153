"""Prepare and join synthesized netlists for OpenSTA"""

import argparse
import re
import sys
from pathlib import Path

MODULE = re.compile(r"^module\s+(\\?\S+?)\s*\(", re.M)
INSTANCE = re.compile(r"^(\s*)(\w+)\s*#\(.*?\)\s*(\\\S+|\w+)\s*\(", re.M | re.S)
CHANNEL_INSTANCE = re.compile(r"g_channel\[(\d+)\]\.u_chan$")


def read(path):
    path = Path(path)
    if not path.is_file():
        sys.exit(f"assemble: missing netlist {path}")
    return path.read_text()


def unit_netlist(work, top, name):
    return read(Path(work) / "results" / "asap7" / top / "base" / name)


def strip_parameters(text, channels=None):
    """Drop the parameters that Yosys writes on blackbox instances, which
    neither OpenSTA nor OpenROAD can read, and give every channel instance
    its own module name."""
    renamed = set()

    def rewrite(match):
        indent, module, name = match.group(1), match.group(2), match.group(3)
        if channels is not None and module == "anf_chan":
            channel = CHANNEL_INSTANCE.search(name)
            if not channel:
                sys.exit(f"assemble: channel instance {name} has no channel number")
            module = f"anf_chan_ch{channel.group(1)}"
            renamed.add(int(channel.group(1)))
        return f"{indent}{module} {name} ("

    text, count = INSTANCE.subn(rewrite, text)
    if channels is not None and renamed != set(range(channels)):
        sys.exit(f"assemble: found channels {sorted(renamed)}, expected {channels}")
    return text, count


def write(parts, out):
    names = [name for part in parts for name in MODULE.findall(part)]
    repeated = sorted({name for name in names if names.count(name) > 1})
    if repeated:
        sys.exit(f"assemble: modules defined more than once: {' '.join(repeated)}")
    Path(out).write_text("\n".join(parts))
    print(f"assemble: {len(names)} modules into {out}")


def strip(args):
    text, count = strip_parameters(read(args.netlist))
    print(f"assemble: parameters dropped from {count} instances")
    write([text], args.out)


def glue(args):
    text, count = strip_parameters(
        unit_netlist(Path(args.build) / "glue", "anf_top", "1_2_yosys.v"), args.channels
    )
    print(f"assemble: glue with {args.channels} channels, {count} unit instances")
    write([text], args.out)


def block(args):
    build = Path(args.build)
    parts = [read(args.glue)]
    print(f"assemble: glue {args.glue}")

    # Add the buffered unit netlists, and a renamed copy of anf_chan per channel
    for unit in args.units:
        parts.append(unit_netlist(build / "units" / unit, unit, "buffered.v"))
        print(f"assemble: {unit}")
    for channel in range(args.channels):
        text = unit_netlist(build / "units" / f"anf_chan_ch{channel}", "anf_chan", "buffered.v")
        text, count = MODULE.subn(f"module anf_chan_ch{channel}(", text, count=1)
        if count != 1:
            sys.exit(f"assemble: no module in the netlist of channel {channel}")
        parts.append(text)
        print(f"assemble: anf_chan_ch{channel}")
    write(parts, args.out)


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)

    # One netlist with blackboxes
    command = commands.add_parser("strip")
    command.add_argument("netlist")
    command.add_argument("--out", required=True)
    command.set_defaults(run=strip)

    # The glue of a whole-block build
    command = commands.add_parser("glue")
    command.add_argument("--build", required=True)
    command.add_argument("--channels", type=int, required=True)
    command.add_argument("--out", required=True)
    command.set_defaults(run=glue)

    # The flat block from the glue and the buffered units
    command = commands.add_parser("block")
    command.add_argument("--build", required=True)
    command.add_argument("--channels", type=int, required=True)
    command.add_argument("--glue", required=True)
    command.add_argument("--out", required=True)
    command.add_argument("units", nargs="+")
    command.set_defaults(run=block)

    args = parser.parse_args()
    args.run(args)


if __name__ == "__main__":
    main()
