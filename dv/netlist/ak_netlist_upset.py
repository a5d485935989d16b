#!/usr/bin/env python3
"""Find TMR copy flip-flops in a Yosys netlist and write their force targets"""

import re
import sys

# Register, bit and two copies upset by tb_ak_netlist
TARGETS = [
    ("IRQ", "u_cfg.u_irq_enable", 5, ("u_copy0", "u_copy1")),
    ("LATENCY", "u_cfg.u_latency", 2, ("u_copy1", "u_copy2")),
]

STATEMENT = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\((.*)\)\s*$", re.S)
KEYWORDS = {"input", "output", "inout", "wire", "reg", "assign", "module", "endmodule", "supply0", "supply1"}


def read_modules(path):
    modules = {}
    name, body = None, []
    with open(path) as netlist:
        for line in netlist:
            if line.startswith("module "):
                name = re.match(r"module\s+(\\\S+|[\w$]+)", line).group(1).lstrip("\\")
                body = []
            elif line.startswith("endmodule"):
                modules[name] = body
                name = None
            elif name is not None:
                body.append(line)
    instances = {}
    for module, lines in modules.items():
        text = re.sub(r"\(\*.*?\*\)", "", "".join(lines), flags=re.S)
        cells = []
        for statement in text.split(";"):
            match = STATEMENT.match(statement)
            if not match or match.group(1) in KEYWORDS:
                continue
            pins = dict(re.findall(r"\.(\w+)\s*\(\s*([^()]*?)\s*\)", match.group(3)))
            cells.append((match.group(1).lstrip("\\"), match.group(2).lstrip("\\"), pins))
        instances[module] = cells
    return instances


def find_path(instances, module, target):
    if module == target:
        return []
    for kind, name, _ in instances.get(module, []):
        if kind in instances:
            below = find_path(instances, kind, target)
            if below is not None:
                return [name] + below
    return None


def reference(names):
    parts = []
    for name in names:
        parts.append(name if re.fullmatch(r"[A-Za-z_]\w*", name) else "\\" + name + " ")
    return ".".join(parts)


def main(netlist, top, output):
    instances = read_modules(netlist)
    if top not in instances:
        print(f"top {top} not in {netlist}")
        return 1
    lines = []
    for label, register, bit, copies in TARGETS:
        for copy, slot in zip(copies, "AB"):
            suffix = f".{register}.{copy}"
            modules = [name for name in instances if name.startswith("ak_tmr_reg_copy$") and name.endswith(suffix)]
            if len(modules) != 1:
                print(f"{label}: {len(modules)} copy modules end in {suffix}, expected 1")
                return 1
            path = find_path(instances, top, modules[0])
            if path is None:
                print(f"{label}: {modules[0]} not instantiated under {top}")
                return 1
            flops = [(kind, name, pins) for kind, name, pins in instances[modules[0]]
                     if kind.startswith("DFF") and re.match(rf"(ak_)?q(\[{bit}\])?\$", name)]
            width = sum(1 for kind, _, _ in instances[modules[0]] if kind.startswith("DFF"))
            if width <= bit or len(flops) != 1:
                print(f"{label}: {len(flops)} flip-flops for bit {bit} in {modules[0]} ({width} in all)")
                return 1
            kind, name, pins = flops[0]
            pin = "QN" if "QN" in pins else "Q"
            target = reference(["dut"] + path + [name, pin])
            lines.append(f"`define AK_UPSET_{label}_{slot} {target}")
            lines.append(f"`define AK_UPSET_{label}_{slot}_NAME \"{'.'.join(path + [name])} ({kind})\"")
            print(f"{label} bit {bit}, {copy}: {'.'.join(path + [name])}.{pin} ({kind}, {width} flip-flops)")
    with open(output, "w") as out:
        out.write("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main(*sys.argv[1:4]))
