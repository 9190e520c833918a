#!/usr/bin/env python3
import argparse
import collections
import gzip
import re
import sys

HOLD_NAME = re.compile(r"^hold\d+$")
INDEX = re.compile(r"\[\d+\]")
FLOP_SUFFIX = re.compile(r"\$_[A-Z0-9_]+_?$")


# LIBERTY PIN DIRECTIONS
def read_liberty(path, cells):
    opener = gzip.open if path.endswith(".gz") else open
    cell = None
    pin = None
    with opener(path, "rt") as text:
        for line in text:
            match = re.match(r"\s*cell\s*\(\s*\"?([\w]+)\"?\s*\)", line)
            if match:
                cell = cells.setdefault(match.group(1), {"pins": {}, "clocked": False})
                pin = None
                continue
            match = re.match(r"\s*(pin|bus)\s*\(\s*\"?([\w]+)\"?\s*\)", line)
            if match and cell is not None:
                pin = match.group(2)
                continue
            match = re.match(r"\s*direction\s*:\s*(\w+)", line)
            if match and cell is not None and pin is not None:
                cell["pins"].setdefault(pin, match.group(1))
                continue
            if re.match(r"\s*clock\s*:\s*true", line) and cell is not None:
                cell["clocked"] = True


# NETLIST
def tokens(text):
    text = re.sub(r"//[^\n]*", "", text)
    pattern = re.compile(r"\\\S+\s|[A-Za-z_][\w$]*(?:\[\d+\])?|\[\d+:\d+\]|[(){},;.:]|\S")
    for match in pattern.finditer(text):
        word = match.group(0)
        yield word.strip() if word.startswith("\\") else word


def net_name(word):
    return word[1:] if word.startswith("\\") else word


def read_netlist(path):
    words = list(tokens(open(path).read()))
    ports = {}
    instances = {}
    position = 0
    end = len(words)
    while position < end:
        word = words[position]
        if word in ("input", "output", "inout", "wire"):
            direction = word
            position += 1
            width = None
            if re.match(r"\[\d+:\d+\]", words[position]):
                high, low = map(int, words[position][1:-1].split(":"))
                width = (high, low)
                position += 1
            while words[position] != ";":
                if words[position] != ",":
                    name = net_name(words[position])
                    if direction != "wire":
                        if width:
                            step = 1 if width[0] >= width[1] else -1
                            for bit in range(width[1], width[0] + step, step):
                                ports[f"{name}[{bit}]"] = direction
                        else:
                            ports[name] = direction
                position += 1
            position += 1
            continue
        if word in ("module", "endmodule", "assign"):
            while position < end and words[position] != ";" and word != "endmodule":
                position += 1
            position += 1
            continue
        # instance: CELL NAME ( .PIN(net), ... );
        cell = word
        name = net_name(words[position + 1])
        position += 2
        assert words[position] == "(", f"unparsed netlist near {cell} {name}"
        position += 1
        pins = {}
        while words[position] != ")":
            if words[position] == ".":
                pin = words[position + 1]
                position += 2
                assert words[position] == "("
                position += 1
                nets = []
                depth = 0
                while not (words[position] == ")" and depth == 0):
                    if words[position] == "{":
                        depth += 1
                    elif words[position] == "}":
                        depth -= 1
                    elif words[position] != ",":
                        nets.append(net_name(words[position]))
                    position += 1
                if len(nets) == 1:
                    pins[pin] = nets[0]
                else:
                    for bit, net in enumerate(reversed(nets)):
                        pins[f"{pin}[{bit}]"] = net
                position += 1
            else:
                position += 1
        position += 1
        assert words[position] == ";", f"unparsed netlist after {name}"
        position += 1
        instances[name] = (cell, pins)
    return ports, instances


# GROUP NAMES
def group_of(name):
    name = FLOP_SUFFIX.sub("", name.strip())
    return INDEX.sub("[*]", name)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("liberty", nargs="+")
    parser.add_argument("--depth", type=int, default=20)
    parser.add_argument("--chains", help="file for one line per chain")
    args = parser.parse_args()

    cells = {}
    for path in args.liberty:
        read_liberty(path, cells)
    ports, instances = read_netlist(args.netlist)

    driver = {}
    loads = collections.defaultdict(list)
    for port, direction in ports.items():
        if direction == "input":
            driver[port] = ("port", port, None)
        elif direction == "output":
            loads[port].append(("port", port, None))
    unknown = set()
    for name, (cell, pins) in instances.items():
        info = cells.get(cell)
        if info is None:
            unknown.add(cell)
            continue
        for pin, net in pins.items():
            direction = info["pins"].get(pin.split("[")[0])
            if direction == "output":
                driver[net] = ("cell", name, pin)
            elif direction == "input":
                loads[net].append(("cell", name, pin))
    if unknown:
        print(f"cells missing from the libraries: {' '.join(sorted(unknown))}")
        return 1

    def kind(name):
        cell = instances[name][0]
        if cells[cell]["clocked"]:
            return "macro" if not cell.startswith(("DFF", "DHL", "DLL", "SDF", "ASYNC")) else "register"
        if cell.startswith(("TIEHI", "TIELO")):
            return "tie"
        return "logic"

    def is_hold(name):
        return HOLD_NAME.match(name) is not None

    def output_nets(name):
        cell, pins = instances[name]
        return [net for pin, net in pins.items()
                if cells[cell]["pins"].get(pin.split("[")[0]) == "output"]

    def input_nets(name):
        cell, pins = instances[name]
        return [(pin, net) for pin, net in pins.items()
                if cells[cell]["pins"].get(pin.split("[")[0]) == "input"]

    def point_label(source, name, pin):
        if source == "port":
            return f"port {group_of(name)}"
        point_kind = kind(name)
        if point_kind == "macro":
            return f"macro {group_of(name)}/{group_of(pin)}"
        if point_kind == "register":
            return f"register {group_of(name)}"
        return f"{point_kind} {group_of(name)}"

    # Nearest timing start points behind a net, through logic cells.
    def starts_of(net):
        found = set()
        frontier = [net]
        seen = set()
        for _ in range(args.depth):
            following = []
            for item in frontier:
                if item in seen:
                    continue
                seen.add(item)
                source = driver.get(item)
                if source is None:
                    found.add(("undriven", None))
                    continue
                if source[0] == "port":
                    found.add((point_label(*source), source[1]))
                    continue
                point_kind = kind(source[1])
                if point_kind in ("register", "macro", "tie"):
                    found.add((point_label(*source), source[1]))
                else:
                    following.extend(n for _, n in input_nets(source[1]))
            if found:
                return found
            frontier = following
            if not frontier:
                break
        return found or {("beyond depth", None)}

    # Nearest timing end points ahead of a net, through logic cells.
    def ends_of(net):
        found = set()
        frontier = [net]
        seen = set()
        for _ in range(args.depth):
            following = []
            for item in frontier:
                if item in seen:
                    continue
                seen.add(item)
                for load in loads.get(item, []):
                    if load[0] == "port":
                        found.add((point_label(*load), load[1]))
                        continue
                    point_kind = kind(load[1])
                    if point_kind in ("register", "macro"):
                        found.add((point_label(*load), load[1]))
                    else:
                        following.extend(output_nets(load[1]))
            if found:
                return found
            frontier = following
            if not frontier:
                break
        return found or {("beyond depth", None)}

    # CHAINS
    holds = [name for name in instances if is_hold(name)]
    heads = []
    for name in holds:
        _, pins = instances[name]
        source = driver.get(pins.get("A"))
        if source is None or source[0] != "cell" or not is_hold(source[1]):
            heads.append(name)

    classes = collections.Counter()
    class_chains = collections.Counter()
    chain_lines = []
    counted = 0
    for head in heads:
        members = []
        stack = [head]
        tail_nets = []
        while stack:
            name = stack.pop()
            members.append(name)
            for net in output_nets(name):
                further = [load for load in loads.get(net, []) if load[0] == "cell" and is_hold(load[1])]
                stack.extend(load[1] for load in further)
                if len(further) < len(loads.get(net, [])):
                    tail_nets.append(net)
        counted += len(members)
        input_net = instances[head][1]["A"]
        source = driver.get(input_net)
        if source is None:
            start = {("undriven", None)}
        elif source[0] == "port" or kind(source[1]) != "logic":
            start = {(point_label(*source), source[1])}
        else:
            start = starts_of(input_net)
        end = set()
        for net in tail_nets:
            end |= ends_of(net)
        # The hold select of an enabled register feeds its own output back,
        # which is never the short path, so it is left out of the starts.
        end_instances = {instance for _, instance in end}
        other = {item for item in start if item[1] not in end_instances}
        if other:
            start = other
        label = (" | ".join(sorted({text for text, _ in start})),
                 " | ".join(sorted({text for text, _ in end})))
        classes[label] += len(members)
        class_chains[label] += 1
        chain_lines.append(f"{len(members)}\t{head}\t{input_net}\t{label[0]}\t{label[1]}")

    print(f"hold buffers {len(holds)}, chains {len(heads)}, counted {counted}")
    print("buffers\tchains\tstart\tend")
    for label, count in classes.most_common():
        print(f"{count}\t{class_chains[label]}\t{label[0]}\t{label[1]}")
    if args.chains:
        with open(args.chains, "w") as out:
            out.write("\n".join(chain_lines) + "\n")
    if counted != len(holds):
        print("some hold buffers are in no chain")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
