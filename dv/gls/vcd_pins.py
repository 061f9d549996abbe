#!/usr/bin/env python3
import argparse
import sys


def parse_args():
    parser = argparse.ArgumentParser()
    parser.add_argument("--map", required=True, help="pin and net names, tab-separated, one pin a line")
    parser.add_argument("--scope", required=True, help="scope of the netlist in the VCD, dotted")
    parser.add_argument("--clock", required=True, help="clock port of the netlist")
    return parser.parse_args()


def read_map(path):
    pins_by_net = {}
    with open(path) as map_file:
        for line in map_file:
            pin, net = line.rstrip("\n").split("\t")
            pins_by_net.setdefault(net, []).append(pin)
    return pins_by_net


def read_header(stream):
    tokens = []
    for line in stream:
        tokens.extend(line.split())
        if b"$enddefinitions" in line:
            return tokens
    sys.exit("vcd_pins: the VCD ends inside its header")


def bit_range(token):
    msb, _, lsb = token[1:-1].partition(b":")
    msb = int(msb)
    lsb = int(lsb) if lsb else msb
    step = -1 if msb >= lsb else 1
    return list(range(msb, lsb + step, step))


def tick_picoseconds(timescale):
    text = timescale.decode().replace(" ", "")
    scales = {"fs": 1e-3, "ps": 1.0, "ns": 1e3, "us": 1e6, "ms": 1e9, "s": 1e12}
    for unit in sorted(scales, key=len, reverse=True):
        if text.endswith(unit):
            return float(text[: -len(unit)]) * scales[unit]
    sys.exit(f"vcd_pins: cannot read the timescale {timescale.decode()}")


def identifiers():
    alphabet = [chr(c) for c in range(33, 127)]
    length = 1
    while True:
        indices = [0] * length
        while True:
            yield "".join(alphabet[i] for i in indices).encode()
            k = length - 1
            while k >= 0 and indices[k] == len(alphabet) - 1:
                indices[k] = 0
                k -= 1
            if k < 0:
                break
            indices[k] += 1
        length += 1


def main():
    args = parse_args()
    pins_by_net = read_map(args.map)
    source = sys.stdin.buffer
    sink = sys.stdout.buffer
    header = read_header(source)
    target_scope = args.scope.encode().split(b".")

    # HEADER
    timescale = None
    scope = []
    net_vars = []
    used_ids = set()
    k = 0
    while k < len(header):
        token = header[k]
        end = header.index(b"$end", k)
        body = header[k + 1 : end]
        if token == b"$timescale":
            timescale = b" ".join(body)
        elif token == b"$scope":
            scope.append(body[1])
        elif token == b"$upscope":
            scope.pop()
        elif token == b"$var":
            used_ids.add(body[2])
            if scope == target_scope:
                net_vars.append(body)
        k = end + 1
    if timescale is None:
        sys.exit("vcd_pins: no timescale in the VCD")
    if not net_vars:
        sys.exit(f"vcd_pins: no variable under {args.scope} in the VCD")

    # PIN VARIABLES
    # A one-bit net keeps its identifier. Every bit of a vector gets its own, and its changes are
    # written bit by bit.
    fresh_ids = (code for code in identifiers() if code not in used_ids)
    scalar_ids = set()
    vector_bits = {}
    declarations = []
    clock_id = None
    found_nets = set()
    for _, width, code, name, *rest in net_vars:
        name_text = name.decode()
        if name_text == args.clock:
            clock_id = code
        if rest and rest[0].startswith(b"["):
            indices = bit_range(rest[0])
            if len(indices) != int(width):
                sys.exit(f"vcd_pins: {name_text} has width {width.decode()} and range {rest[0].decode()}")
            for position, index in enumerate(indices):
                net = f"{name_text}[{index}]"
                pins = pins_by_net.get(net)
                if not pins:
                    continue
                found_nets.add(net)
                bit_code = next(fresh_ids)
                changes = (b"0%s\n" % bit_code, b"1%s\n" % bit_code)
                vector_bits.setdefault(code, {})[len(indices) - 1 - position] = changes
                declarations.extend(b"$var wire 1 %s %s $end\n" % (bit_code, pin.encode()) for pin in pins)
        else:
            pins = pins_by_net.get(name_text)
            if not pins:
                continue
            found_nets.add(name_text)
            scalar_ids.add(code)
            declarations.extend(b"$var wire 1 %s %s $end\n" % (code, pin.encode()) for pin in pins)
    if clock_id is None:
        sys.exit(f"vcd_pins: no clock {args.clock} under {args.scope} in the VCD")

    # Nets tied to a constant by the Verilog reader have no variable in the simulation.
    constant_ids = {}
    for net, value in (("zero_", b"0"), ("one_", b"1")):
        if net in pins_by_net and net not in found_nets:
            found_nets.add(net)
            code = next(fresh_ids)
            constant_ids[code] = value
            declarations.extend(b"$var wire 1 %s %s $end\n" % (code, pin.encode()) for pin in pins_by_net[net])

    missing = [net for net in pins_by_net if net not in found_nets]
    missing_pins = sum(len(pins_by_net[net]) for net in missing)
    mapped_pins = sum(len(pins) for pins in pins_by_net.values()) - missing_pins
    sink.write(b"$timescale %s $end\n" % timescale)
    for part in target_scope:
        sink.write(b"$scope module %s $end\n" % part)
    sink.writelines(declarations)
    sink.write(b"$upscope $end\n" * len(target_scope))
    sink.write(b"$enddefinitions $end\n")

    # VALUE CHANGES
    first_time = None
    last_time = None
    clock_edges = 0
    previous = {}
    output = []
    for line in source:
        kind = line[:1]
        if kind == b"#":
            last_time = int(line[1:])
            output.append(line)
            if first_time is None:
                first_time = last_time
                output.extend(b"%s%s\n" % (value, code) for code, value in constant_ids.items())
        elif kind in b"01xzXZ" and kind:
            code = line[1:].rstrip()
            if code in scalar_ids:
                output.append(line)
                if code == clock_id and last_time != first_time:
                    clock_edges += 1
        elif kind in (b"b", b"B"):
            value, code = line[1:].split()
            bits = vector_bits.get(code)
            if bits is None:
                continue
            if value.strip(b"01"):
                width = max(bits) + 1
                fill = value[:1] if value[:1] in b"xzXZ" else b"0"
                value = value.rjust(width, fill)
                for shift, changes in bits.items():
                    output.append(b"%c%s" % (value[len(value) - 1 - shift], changes[0][1:]))
                previous.pop(code, None)
                continue
            number = int(value, 2)
            old = previous.get(code)
            previous[code] = number
            if old is None:
                output.extend(changes[(number >> shift) & 1] for shift, changes in bits.items())
                continue
            changed = number ^ old
            while changed:
                lowest = changed & -changed
                changes = bits.get(lowest.bit_length() - 1)
                if changes is not None:
                    output.append(changes[1 if number & lowest else 0])
                changed ^= lowest
        if len(output) > 65536:
            sink.writelines(output)
            output.clear()
    sink.writelines(output)
    sink.flush()

    # SUMMARY
    if first_time is None or last_time == first_time:
        sys.exit("vcd_pins: the VCD has no value changes")
    tick = tick_picoseconds(timescale)
    period = 2.0 * (last_time - first_time) * tick / clock_edges if clock_edges else 0.0
    print(f"vcd_pins: {mapped_pins} pins on {len(found_nets)} nets of the VCD, "
          f"{missing_pins} pins on {len(missing)} nets without a variable", file=sys.stderr)
    for net in missing[:10]:
        print(f"vcd_pins: no variable for net {net}", file=sys.stderr)
    print(f"vcd_pins: clock {args.clock} {clock_edges} edges from {first_time} to {last_time}, "
          f"ticks of {timescale.decode()}", file=sys.stderr)
    print(f"vcd_pins: clock period {period:.4f} ps", file=sys.stderr)


if __name__ == "__main__":
    main()
