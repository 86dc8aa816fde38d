#!/usr/bin/env python3
"""Layout wrapper of one unit of swr_core, or of one part of a unit, at the parameters of one build.

The wrapper instantiates the unit's interfaces with the parameters and types
that swr_core gives them in the build, instantiates the unit with the core's
parameters, and turns every signal of each modport into a flat port. The
design is read through slang's AST, so every width is the elaborated one.

usage: unit_wrapper.py --build TOP --unit MODULE --out FILE.sv
                       [--same-as OTHER_TOP] [--check-netlist FILE.v] [--check-boxes FILE]
"""
import argparse
import glob
import json
import os
import re
import subprocess
import sys
import tempfile

BUILD_NAMES = {"swr_ftm_full": "full", "swr_ftm_lite": "lite"}
INTEGER_WIDTHS = {"int": 32, "integer": 32, "shortint": 16, "longint": 64, "byte": 8}


class MapError(Exception):
    pass


def fail(message):
    sys.exit(f"unit_wrapper: {message}")


ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


def build_sources(top):
    """The build's file list and the RAM macro models."""
    result = subprocess.run([sys.executable, os.path.join(ROOT, "scripts", "flist.py"),
                             os.path.join(ROOT, "rtl", f"{top}.f")], capture_output=True, text=True)
    if result.returncode != 0:
        fail(f"cannot expand the file list of {top}: {result.stderr.strip()}")
    return result.stdout.split() + sorted(glob.glob(os.path.join(ROOT, "rtl", "ram", "*.sv")))


def read_design(top):
    """Elaborate the build with slang and index every symbol by address."""
    sources = build_sources(top)
    with tempfile.TemporaryDirectory() as folder:
        dump = os.path.join(folder, "ast.json")
        command = ["slang", "-q", "--top", top, "--ast-json", dump, "--ast-json-detailed-types"]
        result = subprocess.run(command + sources, capture_output=True, text=True)
        if result.returncode != 0:
            fail(f"slang could not elaborate {top}:\n{result.stdout}{result.stderr}")
        with open(dump, encoding="utf-8") as handle:
            tree = json.load(handle)
    index = {}
    stack = [tree]
    while stack:
        node = stack.pop()
        if isinstance(node, dict):
            if "addr" in node and "kind" in node:
                index.setdefault(node["addr"], node)
            stack.extend(node.values())
        elif isinstance(node, list):
            stack.extend(node)
    return tree, index


class Types:
    """Width, enum test and source text of the types in slang's AST."""

    def __init__(self, index):
        self.index = index
        # Type parameters of the interface being read, by their qualified name
        self.local = {}

    def lookup(self, kind):
        # A named type is given as "ADDRESS name"
        if isinstance(kind, str):
            match = re.fullmatch(r"(\d+) (\S+)", kind)
            if match:
                node = self.index.get(int(match.group(1)))
                if node is None and match.group(2) in self.local:
                    return self.lookup(self.local[match.group(2)])
                if node is None:
                    raise MapError(f"type {kind} is not in the AST")
                return node, match.group(2)
            if kind == "logic" or kind == "bit":
                return {"kind": "ScalarType", "name": kind}, None
            raise MapError(f"cannot read type {kind}")
        return kind, None

    def resolve(self, kind):
        """Follow aliases and type parameters down to the type itself."""
        node, name = self.lookup(kind)
        names = [name] if name else []
        while node["kind"] in ("TypeAlias", "TypeParameter"):
            field = "target" if node["kind"] == "TypeAlias" else "type"
            node, name = self.lookup(node[field])
            if name:
                names.append(name)
        return node, names

    def width(self, kind):
        node, _ = self.resolve(kind)
        what = node["kind"]
        if what == "ScalarType":
            return 1
        if what == "PredefinedIntegerType":
            return INTEGER_WIDTHS[node["name"]]
        if what == "PackedArrayType":
            match = re.fullmatch(r"\[(-?\d+):(-?\d+)\]", node["range"])
            if not match:
                raise MapError(f"cannot read range {node['range']}")
            length = abs(int(match.group(1)) - int(match.group(2))) + 1
            return length * self.width(node["elementType"])
        if what == "PackedStructType":
            return sum(self.width(field["type"]) for field in node["members"] if field["kind"] == "Field")
        if what == "PackedUnionType":
            return max(self.width(field["type"]) for field in node["members"] if field["kind"] == "Field")
        if what == "EnumType":
            return self.width(node["baseType"])
        raise MapError(f"no flat width for a type of kind {what}")

    def enum_name(self, kind):
        """The package name of an enum, '' for an enum declared elsewhere, None for no enum."""
        node, names = self.resolve(kind)
        if node["kind"] != "EnumType":
            return None
        for name in names:
            if "::" in name:
                return name
        return ""

    def text(self, kind):
        """Source text of a type, for an interface's type parameter."""
        node, names = self.resolve(kind)
        for name in names:
            if "::" in name:
                return name
        if node["kind"] == "ScalarType":
            return node["name"]
        if node["kind"] == "PackedArrayType":
            element, _ = self.resolve(node["elementType"])
            if element["kind"] == "ScalarType":
                return f"{element['name']} {node['range']}"
        raise MapError(f"cannot write type {names or node['kind']} as source text")


def find_instance(node, name):
    stack = [node]
    while stack:
        item = stack.pop()
        if isinstance(item, dict):
            if item.get("kind") == "Instance" and item.get("name") == name:
                return item
            stack.extend(item.values())
        elif isinstance(item, list):
            stack.extend(item)
    return None


def body_of(instance, index):
    """An instance's body; slang writes a body shared with an earlier instance as its address."""
    body = instance["body"]
    if isinstance(body, str):
        body = index.get(int(body.split()[0]))
        if body is None:
            raise MapError(f"body of {instance['name']} is not in the AST")
    return body


def core_scopes(core):
    """Members of the core and of its generate blocks, without entering instances."""
    found = []
    stack = [core["body"]]
    while stack:
        scope = stack.pop()
        for member in scope.get("members", []):
            found.append(member)
            if member.get("kind") in ("GenerateBlock", "GenerateBlockArray"):
                if member.get("isUninstantiated"):
                    continue
                stack.append(member)
    return found


def parameter_value(member):
    value = member.get("value")
    if value is None:
        raise MapError(f"parameter {member['name']} has no value")
    return value


def value_text(value):
    # Write sized constants as plain decimals where they are 32-bit integers
    match = re.fullmatch(r"32'(s?)d(\d+)", value)
    if match:
        return match.group(2)
    return value


class Wrapper:
    def __init__(self, build, unit, tree, index):
        self.build = build
        self.unit = unit
        self.types = Types(index)
        self.index = index
        top = find_instance(tree["design"], build)
        if top is None:
            raise MapError(f"no instance of {build}")
        core = find_instance(top, "u_core")
        if core is None or body_of(core, index).get("name") != "swr_core":
            raise MapError(f"{build} has no u_core of swr_core")
        members = core_scopes(core)
        units = [m for m in members if m.get("kind") == "Instance" and body_of(m, index).get("name") == unit]
        # Look one level down for a part of a unit, such as the ingest's admission
        if not units:
            units = [m for parent in members if parent.get("kind") == "Instance"
                     for m in body_of(parent, index).get("members", [])
                     if m.get("kind") == "Instance" and body_of(m, index).get("name") == unit]
        if len(units) != 1:
            raise MapError(f"swr_core of {build} has {len(units)} instances of {unit}, not one")
        self.instance = units[0]
        self.interfaces = {m["addr"]: m for m in members if m.get("kind") == "Instance"}
        self.ports = []
        self.lines = []

    def module_name(self):
        return f"{self.unit}_{BUILD_NAMES[self.build]}"

    def unit_parameters(self):
        params = []
        for member in body_of(self.instance, self.index)["members"]:
            if member.get("kind") == "Parameter" and not member.get("isLocal"):
                params.append((member["name"], value_text(parameter_value(member))))
            elif member.get("kind") == "TypeParameter" and not member.get("isLocal"):
                params.append((member["name"], self.types.text(member["type"])))
        return params

    def interface_parameters(self, instance):
        params = []
        for member in body_of(instance, self.index)["members"]:
            if member.get("kind") == "Parameter" and member.get("isPort") and not member.get("isLocal"):
                params.append((member["name"], value_text(parameter_value(member))))
            elif member.get("kind") == "TypeParameter" and member.get("isPort") and not member.get("isLocal"):
                params.append((member["name"], self.types.text(member["type"])))
        return params

    def add_port(self, direction, name, kind):
        if any(port[1] == name for port in self.ports):
            raise MapError(f"two flat ports would be named {name}")
        self.ports.append((direction, name, self.types.width(kind)))

    def drive(self, target, source, kind):
        """Assignment of a flat port to a signal, cast where the signal is an enum."""
        enum = self.types.enum_name(kind)
        if enum is None:
            return f"assign {target} = {source};"
        if enum:
            return f"assign {target} = {enum}'({source});"
        # An enum declared inside an interface has no name that can be cast to from here
        return f"assign {{>>{{{target}}}}} = {source};"

    def build_text(self):
        connections = []
        interfaces = []
        assigns = []
        used = set()
        for link in self.instance.get("connections", []):
            port = link["port"]
            name = port["name"]
            if port["kind"] == "Port":
                direction = {"In": "input", "Out": "output"}.get(port["direction"])
                if direction is None:
                    raise MapError(f"port {name} of {self.unit} is {port['direction']}")
                self.add_port(direction, name, port["type"])
                expr = name
                enum = self.types.enum_name(port["type"])
                if direction == "input" and enum is not None:
                    if not enum:
                        raise MapError(f"port {name} is an enum with no package name")
                    expr = f"{enum}'({name})"
                connections.append((name, expr))
                continue
            if port["kind"] != "InterfacePort":
                raise MapError(f"port {name} of {self.unit} is a {port['kind']}")
            address = int(link["ifaceInstance"].split()[0])
            interface = self.index.get(address)
            if interface is None or interface.get("kind") != "Instance":
                raise MapError(f"interface behind port {name} not found")
            if address in used:
                raise MapError(f"interface {interface['name']} is on two ports of {self.unit}")
            used.add(address)
            # Take the modport by name, because a shared body keeps only the first instance's symbols
            wanted = link["modport"].split()[-1]
            modports = [m for m in body_of(interface, self.index)["members"]
                        if m.get("kind") == "Modport" and m["name"] == wanted]
            if len(modports) != 1:
                raise MapError(f"modport {wanted} of port {name} not found")
            modport = modports[0]
            for clock in interface.get("connections", []):
                signal = clock.get("expr", {}).get("symbol", "").split()[-1:]
                if signal != [clock["port"]["name"]]:
                    raise MapError(f"interface {interface['name']} port {clock['port']['name']} is not "
                                   f"tied to the core's own {clock['port']['name']}")
            definition = body_of(interface, self.index)["name"]
            self.types.local = {f"{definition}.{member['name']}": member["type"]
                                for member in body_of(interface, self.index)["members"]
                                if member.get("kind") == "TypeParameter"}
            local = f"{name}_if"
            interfaces.append((body_of(interface, self.index)["name"], self.interface_parameters(interface), local,
                               [clock["port"]["name"] for clock in interface.get("connections", [])]))
            for signal in modport["members"]:
                if signal.get("kind") != "ModportPort":
                    raise MapError(f"modport {modport['name']} holds a {signal.get('kind')}")
                flat = f"{name}_{signal['name']}"
                target = f"{local}.{signal['name']}"
                if signal["direction"] == "In":
                    self.add_port("input", flat, signal["type"])
                    assigns.append(self.drive(target, flat, signal["type"]))
                elif signal["direction"] == "Out":
                    self.add_port("output", flat, signal["type"])
                    assigns.append(f"assign {flat} = {target};")
                else:
                    raise MapError(f"modport signal {flat} is {signal['direction']}")
            connections.append((name, local))
        return self.render(interfaces, assigns, connections)

    def render(self, interfaces, assigns, connections):
        label = BUILD_NAMES[self.build]
        out = [f"// Layout wrapper of {self.unit} as AP-{label} instantiates it", ""]
        out.append(f"module {self.module_name()} (")
        rows = []
        for direction, name, width in self.ports:
            vector = f"[{width - 1}:0]" if width > 1 else ""
            rows.append(f"    {direction:<6} logic {vector:>9} {name}")
        out.append(",\n".join(rows))
        out.append(");")
        out.append("")
        out.append("  // Interfaces with the core's parameters")
        for definition, params, local, clocks in interfaces:
            header = f"  {definition}"
            if params:
                header += " #(" + ", ".join(f".{key}({value})" for key, value in params) + ")"
            out.append(f"{header} {local} (")
            out.append(",\n".join(f"      .{clock}({clock})" for clock in clocks))
            out.append("  );")
        out.append("")
        out.append("  // Flat ports to interface signals")
        out += [f"  {line}" for line in assigns]
        out.append("")
        params = self.unit_parameters()
        header = f"  {self.unit}"
        if params:
            header += " #(\n" + ",\n".join(f"      .{key}({value})" for key, value in params) + "\n  )"
        out.append(f"{header} u_unit (")
        out.append(",\n".join(f"      .{port}({expr})" for port, expr in connections))
        out.append("  );")
        out.append("")
        out.append("endmodule")
        return "\n".join(out) + "\n"


def netlist_ports(path, module):
    """Port bits of one module of a hierarchical netlist, as {name: (direction, highest bit)}."""
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    # A black box may carry a hash of its parameter values after its name
    start = re.search(rf"^module {re.escape(module)}(?:__[0-9a-f]+)?\s*\(", text, re.M)
    if not start:
        raise MapError(f"no module {module} in {path}")
    end = text.find("endmodule", start.end())
    body = text[start.end():end]
    ports = {}
    for match in re.finditer(r"^\s*(input|output|inout)\s+(?:wire\s+)?(\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*(?:,|;)",
                             body, re.M):
        direction, _, high, low, name = match.groups()
        name = name.lstrip("\\")
        top_bit = int(high) if high else 0
        bit = re.fullmatch(r"(.*)\[(\d+)\]", name)
        if bit and not high:
            name, top_bit = bit.group(1), int(bit.group(2))
        base = name.replace(".", "_")
        old = ports.get(base, (direction, -1))
        if old[0] != direction:
            raise MapError(f"netlist port {name} of {module} has bits of both directions")
        ports[base] = (direction, max(old[1], top_bit))
    return ports


def check_netlist(wrapper, path):
    """Compare the wrapper's ports with the unit's ports in a hierarchical netlist."""
    ports = netlist_ports(path, wrapper.unit)
    widths = {name: (direction, width) for direction, name, width in wrapper.ports}
    errors = []
    equal = 0
    # Synthesis adds ports of its own for constants shared across the kept hierarchy
    added = sorted(name for name in ports if re.fullmatch(r"_port\d+_", name))
    for name in added:
        del ports[name]
    for name, (direction, top_bit) in sorted(ports.items()):
        if name not in widths:
            errors.append(f"netlist port {name} has no wrapper port")
            continue
        if widths[name][0] != direction:
            errors.append(f"{name} is {direction} in the netlist and {widths[name][0]} in the wrapper")
        if top_bit >= widths[name][1]:
            errors.append(f"{name} reaches bit {top_bit} in the netlist, the wrapper has {widths[name][1]} bits")
        elif top_bit == widths[name][1] - 1:
            equal += 1
    pruned = len(widths) - len(ports)
    print(f"unit_wrapper: {wrapper.module_name()} against {os.path.basename(path)}: {len(ports)} unit ports, "
          f"{equal} reach their full width, {pruned} wrapper ports removed by synthesis, "
          f"{len(added)} added by synthesis, {len(errors)} mismatches")
    for error in errors:
        print(f"unit_wrapper:   {error}")
    return not errors


def check_boxes(wrapper, path):
    """Compare the wrapper's ports with the unit's black box in the reference of the glue proof,
    which keeps every port bit at the width that the core gives it."""
    ports = netlist_ports(path, wrapper.unit)
    widths = {name: (direction, width) for direction, name, width in wrapper.ports}
    errors = [f"box port {name} has no wrapper port" for name in sorted(set(ports) - set(widths))]
    errors += [f"wrapper port {name} is not on the box" for name in sorted(set(widths) - set(ports))]
    for name in sorted(set(ports) & set(widths)):
        direction, top_bit = ports[name]
        if (direction, top_bit + 1) != widths[name]:
            errors.append(f"{name} is {direction} {top_bit + 1} bits on the box and "
                          f"{widths[name][0]} {widths[name][1]} bits in the wrapper")
    print(f"unit_wrapper: {wrapper.module_name()} against the black box in {os.path.basename(path)}: "
          f"{len(ports)} box ports, {len(widths)} wrapper ports, {len(errors)} mismatches")
    for error in errors:
        print(f"unit_wrapper:   {error}")
    return not errors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True, choices=sorted(BUILD_NAMES))
    parser.add_argument("--unit", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--same-as", choices=sorted(BUILD_NAMES))
    parser.add_argument("--check-netlist")
    parser.add_argument("--check-boxes")
    args = parser.parse_args()

    # Write the wrapper of the named build
    tree, index = read_design(args.build)
    try:
        wrapper = Wrapper(args.build, args.unit, tree, index)
        text = wrapper.build_text()
    except MapError as error:
        fail(f"{args.unit} in {args.build}: {error}")
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    with open(args.out, "w", encoding="utf-8") as handle:
        handle.write(text)
    print(f"unit_wrapper: wrote {args.out} ({len(wrapper.ports)} ports)")

    # Confirm that another build instantiates the unit alike, so one layout serves both
    if args.same_as:
        other_tree, other_index = read_design(args.same_as)
        try:
            other = Wrapper(args.same_as, args.unit, other_tree, other_index).build_text()
        except MapError as error:
            fail(f"{args.unit} in {args.same_as}: {error}")
        mine = text.replace(wrapper.module_name(), "").replace(f"AP-{BUILD_NAMES[args.build]}", "")
        theirs = other.replace(f"{args.unit}_{BUILD_NAMES[args.same_as]}", "").replace(
            f"AP-{BUILD_NAMES[args.same_as]}", "")
        if mine != theirs:
            fail(f"{args.unit} differs between {args.build} and {args.same_as}")
        print(f"unit_wrapper: {args.unit} is the same in {args.build} and {args.same_as}")

    # Compare the ports with a hierarchical netlist of the build, or with the unit's black box
    try:
        if args.check_netlist and not check_netlist(wrapper, args.check_netlist):
            sys.exit(1)
        if args.check_boxes and not check_boxes(wrapper, args.check_boxes):
            sys.exit(1)
    except MapError as error:
        fail(str(error))


if __name__ == "__main__":
    main()
