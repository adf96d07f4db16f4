#!/usr/bin/env python3
"""Cut the child units out of a parent's netlist

The cut module keeps the parent's own cells. A net that joined them to a child pin becomes its
port, an input where a child drives the net and an output where an own cell does. The wrapper
has the parent's name and ports and puts the cut module and the children back together.
"""

import argparse
import os
import re
import sys

TOKEN = re.compile(r"""
    (?P<space>\s+)
  | (?P<escaped>\\\S+)
  | (?P<constant>\d*'s?[bBoOdDhH][0-9a-fA-FxXzZ_?]+)
  | (?P<number>\d+)
  | (?P<name>[A-Za-z_][A-Za-z0-9_$]*)
  | (?P<symbol>[()\[\]{},;.#:=])
""", re.VERBOSE)
COMMENT = re.compile(r"/\*.*?\*/|//[^\n]*", re.DOTALL)
PLAIN_NAME = re.compile(r"^[A-Za-z_][A-Za-z0-9_$]*$")
DIRECTIONS = ("input", "output", "inout")


class NetlistError(Exception):
    pass


def tokenize(text):
    """Tokens as (kind, text, start, end), comments blanked out in place"""
    text = COMMENT.sub(lambda match: " " * len(match.group(0)), text)
    tokens = []
    position = 0
    while position < len(text):
        match = TOKEN.match(text, position)
        if not match:
            line = text.count("\n", 0, position) + 1
            raise NetlistError(f"line {line}: cannot read {text[position:position + 30]!r}")
        kind = match.lastgroup
        if kind != "space":
            value = match.group(0)
            if kind == "escaped":
                kind, value = "name", value[1:]
            tokens.append((kind, value, match.start(), match.end()))
        position = match.end()
    return tokens, text


def verilog_name(name):
    """Name as Verilog text, escaped where it is no plain identifier"""
    return name if PLAIN_NAME.match(name) else f"\\{name} "


def bit_text(bit):
    """Verilog text of one bit: a constant, a scalar net or a bit of a bus"""
    kind, name, index = bit
    if kind == "const":
        return f"1'b{name}"
    return verilog_name(name) if index is None else f"{verilog_name(name)}[{index}]"


def bits_text(bits):
    if len(bits) == 1:
        return bit_text(bits[0])
    return "{ " + ", ".join(bit_text(bit) for bit in bits) + " }"


class Module:
    """One flat gate-level module: ports, nets and instances"""

    def __init__(self):
        self.name = None
        self.port_order = []
        self.directions = {}
        self.ranges = {}
        self.instances = []

    def width_bits(self, name):
        """Bits of a whole net, most significant first"""
        if name not in self.ranges:
            raise NetlistError(f"net {name} is used but not declared")
        bounds = self.ranges[name]
        if bounds is None:
            return [("net", name, None)]
        left, right = bounds
        step = -1 if left >= right else 1
        return [("net", name, index) for index in range(left, right + step, step)]


class Parser:
    def __init__(self, tokens, text):
        self.tokens = tokens
        self.text = text
        self.position = 0

    def peek(self, offset=0):
        index = self.position + offset
        return self.tokens[index] if index < len(self.tokens) else (None, None, len(self.text), 0)

    def take(self, value=None, kind=None):
        token = self.peek()
        if token[0] is None:
            raise NetlistError("netlist ends early")
        if (value is not None and token[1] != value) or (kind is not None and token[0] != kind):
            line = self.text.count("\n", 0, token[2]) + 1
            raise NetlistError(f"line {line}: expected {value or kind}, found {token[1]!r}")
        self.position += 1
        return token

    def number(self):
        return int(self.take(kind="number")[1])

    def parse_module(self):
        module = Module()
        self.take("module")
        module.name = self.take(kind="name")[1]
        if self.peek()[1] == "(":
            self.take("(")
            while self.peek()[1] != ")":
                module.port_order.append(self.take(kind="name")[1])
                if self.peek()[1] == ",":
                    self.take(",")
            self.take(")")
        self.take(";")
        while self.peek()[1] != "endmodule":
            keyword = self.peek()[1]
            if keyword in DIRECTIONS or keyword == "wire":
                self.parse_declaration(module)
            elif keyword == "assign":
                raise NetlistError("assign statements are not handled")
            else:
                self.parse_instance(module)
        self.take("endmodule")
        return module

    def parse_declaration(self, module):
        keyword = self.take()[1]
        bounds = None
        if self.peek()[1] == "[":
            self.take("[")
            left = self.number()
            self.take(":")
            right = self.number()
            self.take("]")
            bounds = (left, right)
        while True:
            name = self.take(kind="name")[1]
            if keyword in DIRECTIONS:
                module.directions[name] = keyword
                module.ranges[name] = bounds
            elif name not in module.ranges:
                module.ranges[name] = bounds
            if self.peek()[1] == ",":
                self.take(",")
                continue
            self.take(";")
            break

    def parse_instance(self, module):
        start = self.peek()[2]
        cell = self.take(kind="name")[1]
        parameters = None
        if self.peek()[1] == "#":
            self.take("#")
            open_at = self.peek()[2]
            self.skip_group("(", ")")
            parameters = self.text[open_at:self.tokens[self.position - 1][3]]
        name = self.take(kind="name")[1]
        self.take("(")
        pins = []
        while self.peek()[1] != ")":
            self.take(".")
            pin = self.take(kind="name")[1]
            self.take("(")
            expression = [] if self.peek()[1] == ")" else self.parse_expression(module)
            self.take(")")
            pins.append((pin, expression))
            if self.peek()[1] == ",":
                self.take(",")
        self.take(")")
        end = self.take(";")[3]
        module.instances.append({"cell": cell, "name": name, "parameters": parameters,
                                 "pins": pins, "text": self.text[start:end]})

    def skip_group(self, opening, closing):
        depth = 0
        while True:
            value = self.take()[1]
            if value == opening:
                depth += 1
            elif value == closing:
                depth -= 1
                if depth == 0:
                    return

    def parse_expression(self, module):
        """Bits of a connection, most significant first"""
        token = self.peek()
        if token[1] == "{":
            self.take("{")
            bits = []
            while True:
                bits.extend(self.parse_expression(module))
                if self.peek()[1] == ",":
                    self.take(",")
                    continue
                self.take("}")
                return bits
        if token[0] == "constant":
            self.take()
            return constant_bits(token[1])
        name = self.take(kind="name")[1]
        if self.peek()[1] != "[":
            return module.width_bits(name)
        self.take("[")
        left = self.number()
        if self.peek()[1] == ":":
            self.take(":")
            right = self.number()
            self.take("]")
            step = -1 if left >= right else 1
            return [("net", name, index) for index in range(left, right + step, step)]
        self.take("]")
        return [("net", name, left)]


def constant_bits(text):
    size, value = text.split("'")
    value = value.lstrip("sS")
    base = {"b": 2, "o": 8, "d": 10, "h": 16}[value[0].lower()]
    digits = value[1:].replace("_", "").lower()
    width = int(size) if size else 32
    if base == 10 or not re.search(r"[xz?]", digits):
        number = int(digits, base)
        return [("const", str((number >> shift) & 1), None) for shift in range(width - 1, -1, -1)]
    per_digit = {2: 1, 8: 3, 16: 4}[base]
    symbols = []
    for digit in digits:
        if digit in "xz?":
            symbols.extend(["x" if digit == "x" else "z"] * per_digit)
        else:
            symbols.extend(format(int(digit, base), f"0{per_digit}b"))
    symbols = (["0"] * width + symbols)[-width:]
    return [("const", symbol, None) for symbol in symbols]


def read_lef_directions(paths):
    """Pin directions of every macro of the LEF files, bus pins by their base name"""
    directions = {}
    for path in paths:
        macro = None
        pin = None
        with open(path, encoding="utf-8", errors="replace") as handle:
            for line in handle:
                words = line.split()
                if not words:
                    continue
                if words[0] == "MACRO" and len(words) > 1:
                    macro = words[1]
                    directions.setdefault(macro, {})
                elif words[0] == "PIN" and macro and len(words) > 1:
                    pin = re.sub(r"\[\d+\]$", "", words[1])
                elif words[0] == "DIRECTION" and macro and pin and len(words) > 1:
                    directions[macro][pin] = words[1].lower()
                elif words[0] == "END" and len(words) > 1 and words[1] == pin:
                    pin = None
                elif words[0] == "END" and len(words) > 1 and words[1] == macro:
                    macro = None
    return directions


def read_lef_sizes(paths):
    """Width times height of every macro of the LEF files, in um2"""
    sizes = {}
    for path in paths:
        macro = None
        with open(path, encoding="utf-8", errors="replace") as handle:
            for line in handle:
                words = line.split()
                if len(words) < 2:
                    continue
                if words[0] == "MACRO":
                    macro = words[1]
                elif words[0] == "SIZE" and macro and len(words) >= 4 and words[2] == "BY":
                    sizes[macro] = float(words[1]) * float(words[3])
                elif words[0] == "END" and words[1] == macro:
                    macro = None
    return sizes


def floorplan_lines(module, own, sizes, ports, cut_bits=0):
    """Cell area and port bits of the module that is laid out, for its floorplan"""
    missing = sorted({instance["cell"] for instance in own if instance["cell"] not in sizes})
    if missing:
        raise NetlistError(f"no size in the LEF files for {' '.join(missing)}")
    area = sum(sizes[instance["cell"]] for instance in own)
    bits = cut_bits + sum(len(module.width_bits(name)) for name in ports)
    return f"area {area:.1f}\nport_bits {bits}\n"


def cut(module, children, cells):
    """Split the module into its own cells and the child instances, and find the cut nets"""
    own = []
    kept = []
    for instance in module.instances:
        if instance["cell"] in children:
            kept.append(instance)
        elif instance["cell"] in cells:
            own.append(instance)
        else:
            raise NetlistError(f"instance {instance['name']} of {instance['cell']} is neither a "
                               "cell of the LEF files nor a child unit")

    # Find the drivers and users of every net bit
    drivers = {}
    own_users = {}
    child_pins = {}
    for instance in own:
        for pin, bits in instance["pins"]:
            direction = cells[instance["cell"]].get(pin)
            if direction is None:
                raise NetlistError(f"cell {instance['cell']} has no pin {pin} in the LEF files")
            for bit in bits:
                if bit[0] != "net":
                    continue
                key = bit[1:]
                own_users.setdefault(key, []).append(instance["name"])
                if direction == "output":
                    drivers.setdefault(key, []).append(("cell", instance["name"], pin))
                elif direction == "inout":
                    raise NetlistError(f"inout pin {pin} of {instance['name']} is not handled")
    for instance in kept:
        for pin, bits in instance["pins"]:
            for offset, bit in enumerate(bits):
                if bit[0] == "net":
                    position = len(bits) - 1 - offset
                    child_pins.setdefault(bit[1:], []).append((instance["name"], pin, position,
                                                               len(bits)))
    for name, direction in module.directions.items():
        for bit in module.width_bits(name):
            key = bit[1:]
            if direction == "input":
                drivers.setdefault(key, []).append(("port", name, None))
            elif direction == "inout":
                raise NetlistError(f"inout port {name} is not handled")
    for key, found in drivers.items():
        if len(found) > 1:
            raise NetlistError(f"net {bit_text(('net',) + key)} has several drivers: {found}")
    return own, kept, drivers, own_users, child_pins


def port_name(taken, instance, pin, position, width):
    base = re.sub(r"[^A-Za-z0-9]+", "_", f"{instance}_{pin}").strip("_")
    base = f"cut_{base}" + (f"_{position}" if width > 1 else "")
    name = base
    count = 1
    while name in taken:
        count += 1
        name = f"{base}_{count}"
    taken.add(name)
    return name


def write_outputs(module, own, kept, drivers, own_users, child_pins, cut_name, out_dir):
    """Write the cut module, the wrapper and a summary of the cut"""
    taken = set(module.ranges)
    rename = {}
    new_inputs = []
    new_outputs = []
    split_outputs = []

    # Keep whole the original ports that the own cells use
    kept_ports = []
    for name in module.port_order:
        direction = module.directions[name]
        keys = [bit[1:] for bit in module.width_bits(name)]
        used = [key for key in keys if key in own_users]
        if not used:
            continue
        if direction == "output":
            own_driven = [key for key in keys if drivers.get(key, [("none",)])[0][0] == "cell"]
            if len(own_driven) != len(keys):
                # Bits that a child drives go to the wrapper, so each bit of this port that an own
                # cell drives becomes a port of its own
                split_outputs.append(name)
                continue
        kept_ports.append(name)
    kept_set = set(kept_ports)

    # Add a port for each net between the own cells and the children
    for key in sorted(own_users, key=lambda key: (key[0], -1 if key[1] is None else key[1])):
        name, _ = key
        if name in kept_set:
            continue
        driver = drivers.get(key, [None])[0]
        is_output_port = module.directions.get(name) == "output"
        pins = child_pins.get(key, [])
        if driver is not None and driver[0] == "port":
            continue
        if driver is None:
            if not pins:
                raise NetlistError(f"net {bit_text(('net',) + key)} feeds own cells and has no "
                                   "driver")
            label = pins[0]
            new = port_name(taken, *label)
            rename[key] = new
            new_inputs.append((new, key))
        elif pins or is_output_port:
            label = pins[0] if pins else ("", name, key[1] or 0, 2 if key[1] is not None else 1)
            new = port_name(taken, *label)
            rename[key] = new
            new_outputs.append((new, key))

    # Write the cut module
    lines = [f"// Own logic of {module.name}, its child units cut out",
             f"module {cut_name}("]
    port_list = [verilog_name(name) for name in kept_ports]
    port_list += [new for new, _ in new_inputs] + [new for new, _ in new_outputs]
    lines.append("    " + ",\n    ".join(port_list) + ");")
    for name in kept_ports:
        bounds = module.ranges[name]
        width = f" [{bounds[0]}:{bounds[1]}]" if bounds else ""
        lines.append(f"  {module.directions[name]}{width} {verilog_name(name)};")
    for new, _ in new_inputs:
        lines.append(f"  input {new};")
    for new, _ in new_outputs:
        lines.append(f"  output {new};")
    wires = set()
    for instance in own:
        for _, bits in instance["pins"]:
            for bit in bits:
                if bit[0] == "net" and bit[1:] not in rename and bit[1] not in kept_set:
                    wires.add(bit[1])
    for name in sorted(wires):
        bounds = module.ranges[name]
        width = f" [{bounds[0]}:{bounds[1]}]" if bounds else ""
        lines.append(f"  wire{width} {verilog_name(name)};")
    for instance in own:
        connections = []
        for pin, bits in instance["pins"]:
            mapped = [("net", rename[bit[1:]], None) if bit[0] == "net" and bit[1:] in rename
                      else bit for bit in bits]
            connections.append(f"    .{pin}({bits_text(mapped) if mapped else ''})")
        lines.append(f"  {instance['cell']} {verilog_name(instance['name'])} (")
        lines.append(",\n".join(connections))
        lines.append("  );")
    lines.append("endmodule")
    with open(os.path.join(out_dir, "layout.v"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")

    # Write the wrapper with the parent's ports
    instance_name = "u_cut"
    names = {instance["name"] for instance in module.instances}
    while instance_name in names:
        instance_name = "u_" + instance_name
    lines = [f"// {module.name} from its cut own logic and its child units",
             f"module {module.name}("]
    lines.append("    " + ",\n    ".join(verilog_name(name) for name in module.port_order) + ");")
    for name in module.port_order:
        bounds = module.ranges[name]
        width = f" [{bounds[0]}:{bounds[1]}]" if bounds else ""
        lines.append(f"  {module.directions[name]}{width} {verilog_name(name)};")
    used = set(name for _, (name, _) in new_inputs + new_outputs)
    for instance in kept:
        for _, bits in instance["pins"]:
            used.update(bit[1] for bit in bits if bit[0] == "net")
    for name in sorted(used - set(module.directions)):
        bounds = module.ranges[name]
        width = f" [{bounds[0]}:{bounds[1]}]" if bounds else ""
        lines.append(f"  wire{width} {verilog_name(name)};")
    connections = [f"    .{verilog_name(name)}({verilog_name(name)})" for name in kept_ports]
    connections += [f"    .{new}({bit_text(('net',) + key)})" for new, key in new_inputs + new_outputs]
    lines.append(f"  {cut_name} {instance_name} (")
    lines.append(",\n".join(connections))
    lines.append("  );")
    for instance in kept:
        lines.append("  " + instance["text"])
    lines.append("endmodule")
    with open(os.path.join(out_dir, "wrapper.v"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")

    return {"kept_ports": kept_ports, "inputs": len(new_inputs), "outputs": len(new_outputs),
            "split": split_outputs}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", help="gate-level netlist of the parent, one flat module")
    parser.add_argument("out_dir", help="folder for layout.v, wrapper.v and cut.txt")
    parser.add_argument("--children", nargs="*", default=[],
                        help="modules that are cut out where the parent holds them")
    parser.add_argument("--lefs", nargs="+", required=True,
                        help="LEF files of every cell and macro of the netlist")
    parser.add_argument("--suffix", default="_cut", help="added to the parent's name")
    args = parser.parse_args()

    os.makedirs(args.out_dir, exist_ok=True)
    summary_path = os.path.join(args.out_dir, "cut.txt")
    for stale in ("layout.v", "wrapper.v", "cut.txt"):
        if os.path.exists(os.path.join(args.out_dir, stale)):
            os.remove(os.path.join(args.out_dir, stale))
    try:
        with open(args.netlist, encoding="utf-8", errors="replace") as handle:
            tokens, text = tokenize(handle.read())
        parser_state = Parser(tokens, text)
        while parser_state.peek()[1] is not None and parser_state.peek()[1] != "module":
            parser_state.take()
        module = parser_state.parse_module()
        if parser_state.peek()[1] is not None:
            raise NetlistError("the netlist holds more than one module")
        cells = read_lef_directions(args.lefs)
        sizes = read_lef_sizes(args.lefs)
        children = set(args.children) - {module.name}
        own, kept, drivers, own_users, child_pins = cut(module, children, cells)
    except (NetlistError, OSError) as error:
        print(f"cut: FAIL {args.netlist}: {error}")
        return 1

    print(f"cut: {module.name}: {len(own)} own cells, {len(kept)} child instances")
    if not kept:
        with open(args.netlist, encoding="utf-8") as source, \
                open(os.path.join(args.out_dir, "layout.v"), "w", encoding="utf-8") as target:
            target.write(source.read())
        try:
            floorplan = floorplan_lines(module, own, sizes, module.port_order)
        except NetlistError as error:
            print(f"cut: FAIL {args.netlist}: {error}")
            return 1
        with open(summary_path, "w", encoding="utf-8") as handle:
            handle.write(f"design {module.name}\ncells {len(own)}\nchildren none\n{floorplan}")
        return 0

    cut_name = module.name + args.suffix
    try:
        result = write_outputs(module, own, kept, drivers, own_users, child_pins, cut_name,
                               args.out_dir)
        floorplan = floorplan_lines(module, own, sizes, result["kept_ports"],
                                    result["inputs"] + result["outputs"])
    except NetlistError as error:
        print(f"cut: FAIL {args.netlist}: {error}")
        return 1
    child_list = " ".join(f"{instance['name']}:{instance['cell']}" for instance in kept)
    with open(summary_path, "w", encoding="utf-8") as handle:
        handle.write(f"design {cut_name}\ncells {len(own)}\nchildren {child_list}\n"
                     f"kept_ports {len(result['kept_ports'])}\ncut_inputs {result['inputs']}\n"
                     f"cut_outputs {result['outputs']}\n"
                     f"split_outputs {' '.join(result['split']) or 'none'}\n")
        handle.write(floorplan)
    print(f"cut: {cut_name}: {len(result['kept_ports'])} ports of {module.name}, "
          f"{result['inputs']} inputs and {result['outputs']} outputs at the cut")
    if result["split"]:
        print(f"cut: outputs split into bits, a child drives the others: "
              f"{' '.join(result['split'])}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
