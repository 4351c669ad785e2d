#!/usr/bin/env python3
import re
import sys
from pathlib import Path

USAGE = "usage: unit_shell.py FILE_LIST TOP_FILE UNIT OUT_FILE"


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def split_top_level(text, separator=","):
    parts, depth, current = [], 0, []
    for char in text:
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        if char == separator and depth == 0:
            parts.append("".join(current))
            current = []
        else:
            current.append(char)
    parts.append("".join(current))
    return [part.strip() for part in parts if part.strip()]


def closing_paren(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    raise ValueError("unbalanced parentheses")


def substitute(text, values):
    # Parameters may refer to each other, so substitute until nothing changes.
    for _ in range(8):
        new = text
        for name, value in values.items():
            new = re.sub(rf"\b{name}\b", f"({value})", new)
        if new == text:
            return text
        text = new
    raise ValueError(f"parameters do not resolve in {text}")


# INTERFACES
def parse_interface(text):
    header = re.match(r"\s*interface\s+(\w+)\s*", text)
    name = header.group(1)
    rest = text[header.end():]
    parameters = {}
    if rest.startswith("#"):
        open_at = rest.index("(")
        close_at = closing_paren(rest, open_at)
        for item in split_top_level(rest[open_at + 1:close_at]):
            found = re.match(r"parameter\s+.*?(\w+)\s*=\s*(.+)$", item, re.S)
            parameters[found.group(1)] = found.group(2).strip()
        rest = rest[close_at + 1:]
    body = rest[rest.index(";") + 1:rest.rindex("endinterface")]

    imports = re.findall(r"^\s*(import\s+[\w:*]+\s*;)", body, re.M)
    locals_ = {m.group(1): m.group(2).strip()
               for m in re.finditer(r"localparam\s+[^=;]*?(\w+)\s*=\s*([^;]+);", body)}

    modports = {}
    for found in re.finditer(r"modport\s+(\w+)\s*\((.*?)\)\s*;", body, re.S):
        directions = {}
        direction = None
        for item in split_top_level(found.group(2)):
            words = item.split()
            if words[0] in ("input", "output"):
                direction = words[0]
                words = words[1:]
            directions[words[0]] = direction
        modports[found.group(1)] = directions

    body = re.sub(r"modport\s+\w+\s*\(.*?\)\s*;", "", body, flags=re.S)
    members = {}
    for statement in body.split(";"):
        statement = " ".join(statement.split())
        if not statement or statement.startswith(("import", "localparam")):
            continue
        found = re.match(r"(.+?)\s*\b(\w+)$", statement)
        members[found.group(2)] = found.group(1)
    return name, {"parameters": parameters, "locals": locals_, "imports": imports,
                  "modports": modports, "members": members}


# TOP LEVEL
def parse_top(text, interfaces, unit):
    instances = {}
    pattern = re.compile(r"\b(" + "|".join(interfaces) + r")\s*(#\s*\(.*?\))?\s*(\w+)\s*\(\s*\)\s*;", re.S)
    for found in pattern.finditer(text):
        overrides = {}
        if found.group(2):
            for item in re.finditer(r"\.(\w+)\s*\(([^()]*(?:\([^()]*\)[^()]*)*)\)", found.group(2)):
                overrides[item.group(1)] = item.group(2).strip()
        instances[found.group(3)] = (found.group(1), overrides)

    found = re.search(rf"\b{unit}\s*(?:(#\s*\()|(?=\w+\s*\())", text)
    if not found:
        sys.exit(f"{unit} is not instantiated in the top level")
    overrides = {}
    rest = found.end()
    if found.group(1):
        close_at = closing_paren(text, found.end() - 1)
        for item in split_top_level(text[found.end():close_at]):
            port = re.match(r"\.(\w+)\s*\((.*)\)$", item, re.S)
            overrides[port.group(1)] = port.group(2).strip()
        rest = close_at + 1
    open_at = text.index("(", rest)
    connections = {}
    for item in split_top_level(text[open_at + 1:closing_paren(text, open_at)]):
        port = re.match(r"\.(\w+)\s*\((.*)\)$", item, re.S)
        connections[port.group(1)] = port.group(2).strip()
    return instances, connections, overrides


# UNIT HEADER
def parse_unit(text, unit):
    found = re.search(rf"\bmodule\s+{unit}\b", text)
    rest = text[found.end():]
    open_at = rest.index("(")
    preamble = rest[:open_at]
    parameters = {}
    if "#" in preamble:
        close_at = closing_paren(rest, open_at)
        for item in split_top_level(rest[open_at + 1:close_at]):
            found = re.match(r"parameter\s+.*?(\w+)\s*=\s*(.+)$", item, re.S)
            parameters[found.group(1)] = found.group(2).strip()
        open_at = rest.index("(", close_at)
    imports = re.findall(r"import\s+[\w:*]+", rest[:open_at])
    ports = []
    direction = kind = None
    for item in split_top_level(rest[open_at + 1:closing_paren(rest, open_at)]):
        words = " ".join(item.split())
        interface_port = re.match(r"(\w+)\.(\w+)\s+(\w+)$", words)
        if interface_port:
            ports.append(("interface", interface_port.group(1), interface_port.group(2),
                          interface_port.group(3)))
            continue
        plain = re.match(r"(input|output)\s+(.*?)\s*\b(\w+)$", words)
        if plain:
            direction, kind = plain.group(1), plain.group(2) or "logic"
            ports.append(("plain", direction, kind, plain.group(3)))
        elif re.match(r"\w+$", words) and direction:
            ports.append(("plain", direction, kind, words))
        else:
            sys.exit(f"{unit}: port not understood: {words}")
    return [f"{line};" for line in imports], parameters, ports


# A unit alone would take each interface at its default parameters. The shell instantiates the
# unit's interfaces as pds_top does and brings each modport member out as a port named
# port.member, the name synthesis gives an interface port of the top, so the port tables apply.
def main():
    if len(sys.argv) != 5:
        sys.exit(USAGE)
    file_list, top_file, unit, out_file = sys.argv[1:]

    sources = []
    for line in Path(file_list).read_text().splitlines():
        line = line.split("//")[0].strip()
        if line:
            sources.append(line)

    interfaces = {}
    unit_text = None
    for source in sources:
        text = strip_comments(Path(source).read_text())
        for found in re.finditer(r"^\s*interface\b.*?^\s*endinterface", text, re.S | re.M):
            name, description = parse_interface(found.group(0))
            interfaces[name] = description
        if re.search(rf"^\s*module\s+{unit}\b", text, re.M):
            unit_text = text
    if unit_text is None:
        sys.exit(f"module {unit} not found in {file_list}")

    instances, connections, unit_overrides = parse_top(strip_comments(Path(top_file).read_text()),
                                                       interfaces, unit)
    unit_imports, unit_parameters, ports = parse_unit(unit_text, unit)
    unknown = set(unit_overrides) - set(unit_parameters)
    if unknown:
        sys.exit(f"{unit}: the top level sets unknown parameters {sorted(unknown)}")
    unit_values = dict(unit_parameters)
    unit_values.update(unit_overrides)

    imports = list(dict.fromkeys(unit_imports))
    declarations = []
    bodies = []
    binds = []
    for port in ports:
        if port[0] == "plain":
            _, direction, kind, name = port
            declarations.append(f"{direction} {substitute(kind, unit_values)} {name}")
            binds.append(f".{name} ({name})")
            continue

        _, interface, modport, name = port
        found = re.match(r"(\w+)\.(\w+)$", connections.get(name, ""))
        if not found or found.group(1) not in instances:
            sys.exit(f"{unit}.{name}: not joined to an interface in the top level")
        instance, top_modport = found.group(1), found.group(2)
        top_interface, overrides = instances[instance]
        if top_interface != interface or top_modport != modport:
            sys.exit(f"{unit}.{name}: the top level gives {top_interface}.{top_modport}")

        description = interfaces[interface]
        imports.extend(line for line in description["imports"] if line not in imports)
        values = dict(description["locals"])
        values.update(description["parameters"])
        values.update(overrides)
        assignments = ", ".join(f".{key} ({value})" for key, value in overrides.items())
        parameters = f" #({assignments})" if assignments else ""
        bodies.append(f"  {interface}{parameters} {name} ();")

        for member, direction in description["modports"][modport].items():
            kind = substitute(description["members"][member], values)
            port_name = f"\\{name}.{member} "
            declarations.append(f"{direction} {kind} {port_name}")
            if direction == "input":
                bodies.append(f"  assign {name}.{member} = {port_name};")
            else:
                bodies.append(f"  assign {port_name} = {name}.{member};")
        binds.append(f".{name} ({name}.{modport})")

    lines = [f"// Generated by syn/layout/unit_shell.py from the top level: {unit} with its interfaces as pds_top sizes them.",
             f"module {unit}_shell"]
    lines += [f"  {line}" for line in imports]
    lines.append("(")
    lines += [f"  {text}," for text in declarations[:-1]] + [f"  {declarations[-1]}", ");"]
    lines += bodies
    lines.append("")
    assignments = ", ".join(f".{key} ({value})" for key, value in unit_overrides.items())
    lines.append(f"  {unit}{f' #({assignments})' if assignments else ''} u_unit (")
    lines += [f"    {text}," for text in binds[:-1]] + [f"    {binds[-1]}", "  );"]
    lines.append("")
    lines.append("endmodule")
    Path(out_file).write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
