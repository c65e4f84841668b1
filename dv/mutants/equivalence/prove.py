#!/usr/bin/env python3
"""Proves surviving mutants equivalent to the design, one config per row id."""
import argparse
import json
import re
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))
import run  # noqa: E402  the mutants' own table reader and line patcher

FLOPS = ("$dff", "$dffe", "$sdff", "$sdffe", "$sdffce", "$adff", "$adffe", "$aldff", "$aldffe",
         "$dffsr", "$dffsre", "$ff")


# SEQUENTIAL MITER
# A config with a [miter] section is proved on a miter of the unmutated and the mutated unit. The
# two copies power up in the same arbitrary state, the reset named in the config is asserted in
# the first cycle, and the outputs must agree in every cycle after it. Tying the power-up states
# together matters for flops without a reset, which would otherwise start apart in the two copies.
# A parameters setting overrides parameters of the unit, NAME=VALUE each.
def read_sides(settings, work):
    files = settings["files"].split()
    top = settings["top"]
    overrides = "".join(f"-G {value} " for value in settings.get("parameters", "").split())
    lines = []
    for side in ("gold", "gate"):
        sources = [f"{side}/{name}" if name.startswith("rtl/") else f"gold/{name}" for name in files]
        lines += [
            f"read_slang --allow-toplevel-iface-ports {overrides}--top {top} {' '.join(sources)}",
            f"hierarchy -top {top}",
            "proc; flatten; memory; opt_clean",
            f"rename {top} {side}",
            f"write_rtlil {side}.il",
            f"write_json {side}.json",
            "design -reset",
        ]
    (work / "sides.ys").write_text("\n".join(lines) + "\n")


# A mask entry names an output and the outputs that qualify it, joined by & and each perhaps
# inverted by !. The output is compared only while its qualifier holds, for data that its reader
# takes only together with its valid. A qualifier can be one bit of an output, such as the
# valid bit of an error event (link_err[34]).
def view(work, side, masks):
    ports = json.loads((work / f"{side}.json").read_text())["modules"][side]["ports"]
    outputs = {key for key, port in ports.items() if port["direction"] == "output"}
    # A trailing index selects a bit only where the name without it is an output, because
    # interface ports keep their own indices in their names (beat_out[0].valid).
    def split(term):
        text = term.lstrip("!")
        found = re.fullmatch(r"(.*)\[(\d+)\]", text)
        if text not in outputs and found and found.group(1) in outputs:
            return found.group(1), f"[{found.group(2)}]"
        return text, ""

    named = set(masks) | {split(term)[0] for value in masks.values() for term in value.split("&")}
    if named - outputs:
        sys.exit(f"miter: mask names no output {' '.join(sorted(named - outputs))}")

    def name(text):
        return f"\\{text} "
    lines = [f"module {side}_view ("]
    lines.append(",\n".join(f"  {'input' if port['direction'] == 'input' else 'output'} "
                            f"[{len(port['bits']) - 1}:0] {name(key)}" for key, port in ports.items()))
    lines.append(");")
    for key, port in ports.items():
        if port["direction"] != "input":
            lines.append(f"  wire [{len(port['bits']) - 1}:0] {name('unit_' + key)};")
    lines.append(f"  {side} unit (")
    lines.append(",\n".join(f"    .{name(key)}({name(key if port['direction'] == 'input' else 'unit_' + key)})"
                            for key, port in ports.items()))
    lines.append("  );")
    for key, port in ports.items():
        if port["direction"] == "input":
            continue
        if key in masks:
            terms = []
            for term in masks[key].split("&"):
                base, index = split(term)
                terms.append(("!" if term.startswith("!") else "") + name("unit_" + base) + index)
            lines.append(f"  assign {name(key)} = ({' && '.join(terms)}) ? {name('unit_' + key)} : "
                         f"{len(port['bits'])}'d0;")
        else:
            lines.append(f"  assign {name(key)} = {name('unit_' + key)};")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def miter_script(settings, work):
    masks = dict(line.split() for line in settings.get("mask", "").split(",") if line.strip())
    lines = ["read_rtlil gold.il", "read_rtlil gate.il"]
    gold, gate = "gold", "gate"
    if masks:
        (work / "view.v").write_text(view(work, "gold", masks) + view(work, "gate", masks))
        lines.append("read_verilog view.v")
        gold, gate = "gold_view", "gate_view"
    lines += [
        f"miter -equiv -flatten -make_assert {gold} {gate} miter",
        "hierarchy -top miter",
        "opt_clean",
        "write_json miter.json",
    ]
    (work / "miter.ys").write_text("\n".join(lines) + "\n")


# FLOP MERGING
# A gate flop whose next state is built exactly as its gold twin's, from the same inputs and from
# flops merged in turn, holds the same value in every cycle, because the twins start alike. Such
# flops are merged into their gold twins before the proof, so that the prover sees only the
# flops that the fault can reach. The merged set starts with every pair and loses each pair whose
# next state differs, until none is lost.
def merge_twins(module, pairs):
    drivers = {}
    for name, item in module["cells"].items():
        for port, direction in item["port_directions"].items():
            if direction == "output":
                for index, bit in enumerate(item["connections"][port]):
                    drivers[bit] = (name, port, index)
    inputs = {bit: (port, index) for port, net in module["ports"].items()
              if net["direction"] == "input" for index, bit in enumerate(net["bits"])}
    gold_of = dict((gate, gold) for gold, gate in pairs)
    merged = set(gold_of)

    while True:
        shapes = {}
        memo = {}
        numbers = {}

        def shape(bit):
            if not isinstance(bit, int):
                return ("const", bit)
            if bit in memo:
                return memo[bit]
            if bit in inputs:
                result = ("input",) + inputs[bit]
            elif bit not in drivers:
                result = ("open", bit)
            else:
                name, port, index = drivers[bit]
                item = module["cells"][name]
                if item["type"] in FLOPS:
                    owner = gold_of[bit] if bit in merged else bit
                    result = ("state", owner)
                elif bitwise(item):
                    result = bit_shape(item, index)
                else:
                    result = ("out", cell_shape(name), port, index)
            memo[bit] = result
            return result

        # A mux or a bitwise gate of equal widths is followed bit by bit, so that a fault in
        # one bit of a wide select does not set apart the other bits.
        def bitwise(item):
            widths = {key: int(value, 2) for key, value in item["parameters"].items()
                      if key in ("A_WIDTH", "B_WIDTH", "Y_WIDTH")}
            signed = any(int(item["parameters"].get(key, "0"), 2) for key in ("A_SIGNED", "B_SIGNED"))
            if item["type"] in ("$mux", "$pmux"):
                return True
            if item["type"] in ("$and", "$or", "$xor", "$xnor"):
                return not signed and len(set(widths.values())) == 1
            if item["type"] == "$not":
                return not signed and widths.get("A_WIDTH") == widths.get("Y_WIDTH")
            return False

        def bit_shape(item, index):
            connections = item["connections"]
            if item["type"] == "$mux":
                return ("$mux", shape(connections["S"][0]), shape(connections["A"][index]),
                        shape(connections["B"][index]))
            if item["type"] == "$pmux":
                width = len(connections["A"])
                return ("$pmux", tuple(shape(bit) for bit in connections["S"]),
                        shape(connections["A"][index]),
                        tuple(shape(connections["B"][case * width + index])
                              for case in range(len(connections["S"]))))
            if item["type"] == "$not":
                return ("$not", shape(connections["A"][index]))
            return (item["type"], shape(connections["A"][index]), shape(connections["B"][index]))

        def cell_shape(name):
            if name not in shapes:
                item = module["cells"][name]
                connections = tuple(sorted((port, tuple(shape(bit) for bit in bits))
                                           for port, bits in item["connections"].items()
                                           if item["port_directions"][port] == "input"))
                key = (item["type"], tuple(sorted(item["parameters"].items())), connections)
                shapes[name] = numbers.setdefault(key, len(numbers))
            return shapes[name]

        def next_state(bit):
            name, port, index = drivers[bit]
            item = module["cells"][name]
            width = len(item["connections"]["Q"])
            parts = []
            for key, bits in sorted(item["connections"].items()):
                if item["port_directions"][key] != "input":
                    continue
                parts.append((key, shape(bits[index]) if len(bits) == width else tuple(shape(b) for b in bits)))
            values = tuple(sorted((key, value[::-1][index] if len(value) == width and set(value) <= set("01xz")
                                   else value) for key, value in item["parameters"].items()
                                  if key not in ("WIDTH",)))
            return (item["type"], values, tuple(parts))

        lost = {gate for gate in merged if next_state(gate) != next_state(gold_of[gate])}
        if not lost:
            break
        merged -= lost

    # Every reader of a merged gate flop reads its gold twin, and the gate flop goes.
    def replace(bits):
        return [gold_of[bit] if bit in merged else bit for bit in bits]
    for name in [name for name, item in module["cells"].items()
                 if item["type"] in FLOPS and any(bit in merged for bit in item["connections"]["Q"])]:
        item = module["cells"][name]
        if all(bit in merged for bit in item["connections"]["Q"]):
            del module["cells"][name]
    for item in module["cells"].values():
        for port, bits in item["connections"].items():
            if item["port_directions"][port] == "input":
                item["connections"][port] = replace(bits)
    for net in module["ports"].values():
        if net["direction"] != "input":
            net["bits"] = replace(net["bits"])
    return [(gold, gate) for gold, gate in pairs if gate not in merged], len(merged)


def tie_power_up(work, reset, invariant=None):
    design = json.loads((work / "miter.json").read_text())
    module = design["modules"]["miter"]
    names = {name: net["bits"] for name, net in module["netnames"].items() if not net.get("hide_name")}
    bit_names = {}
    for name, bits in names.items():
        for index, bit in enumerate(bits):
            bit_names.setdefault(bit, []).append((name, index))

    gold_bits, gate_bits = [], []
    for cell in module["cells"].values():
        if cell["type"] not in FLOPS:
            continue
        for bit in cell["connections"]["Q"]:
            for name, index in bit_names.get(bit, []):
                twin = names.get("gate." + name[len("gold."):]) if name.startswith("gold.") else None
                if twin is not None and len(twin) == len(names[name]):
                    gold_bits.append(bit)
                    gate_bits.append(twin[index])
                    break
    if not gold_bits:
        sys.exit("miter: no flop of the gold copy found its twin")
    pairs, merged = merge_twins(module, list(zip(gold_bits, gate_bits)))
    (work / "merged").write_text(f"{merged} gate flop bits merged into their gold twins, {len(pairs)} left\n")
    gold_bits = [gold for gold, gate in pairs]
    gate_bits = [gate for gold, gate in pairs]

    used = [bit for net in module["netnames"].values() for bit in net["bits"]]
    used += [bit for item in module["cells"].values() for bits in item["connections"].values() for bit in bits]
    used += [bit for port in module["ports"].values() for bit in port["bits"]]
    next_bit = 1 + max(bit for bit in used if isinstance(bit, int))
    def fresh():
        nonlocal next_bit
        next_bit += 1
        return next_bit - 1

    def cell(kind, connections, directions, **parameters):
        module["cells"][f"$tie${len(module['cells'])}"] = {
            "hide_name": 1, "type": kind, "attributes": {},
            "parameters": {key: format(value, "032b") for key, value in parameters.items()},
            "port_directions": directions, "connections": connections}

    first, later, same, allowed = fresh(), fresh(), fresh(), fresh()
    width = len(gold_bits)
    cell("$initstate", {"Y": [first]}, {"Y": "output"})
    cell("$not", {"A": [first], "Y": [later]}, {"A": "input", "Y": "output"},
         A_SIGNED=0, A_WIDTH=1, Y_WIDTH=1)
    if width:
        cell("$eq", {"A": gold_bits, "B": gate_bits, "Y": [same]},
             {"A": "input", "B": "input", "Y": "output"},
             A_SIGNED=0, B_SIGNED=0, A_WIDTH=width, B_WIDTH=width, Y_WIDTH=1)
        cell("$or", {"A": [later], "B": [same], "Y": [allowed]},
             {"A": "input", "B": "input", "Y": "output"},
             A_SIGNED=0, B_SIGNED=0, A_WIDTH=1, B_WIDTH=1, Y_WIDTH=1)
        cell("$assume", {"A": [allowed], "EN": ["1"]}, {"A": "input", "EN": "input"})

    for name in reset.split():
        port = names.get("in_" + name.lstrip("!"))
        if port is None or len(port) != 1:
            sys.exit(f"miter: no one-bit input {name.lstrip('!')}")
        asserted = port[0]
        if name.startswith("!"):
            asserted = fresh()
            cell("$not", {"A": port, "Y": [asserted]}, {"A": "input", "Y": "output"},
                 A_SIGNED=0, A_WIDTH=1, Y_WIDTH=1)
        held = fresh()
        cell("$or", {"A": [later], "B": [asserted], "Y": [held]},
             {"A": "input", "B": "input", "Y": "output"},
             A_SIGNED=0, B_SIGNED=0, A_WIDTH=1, B_WIDTH=1, Y_WIDTH=1)
        cell("$assume", {"A": [held], "EN": ["1"]}, {"A": "input", "EN": "input"})

    checks = [item for item in module["cells"].values() if item["type"] == "$assert"]
    if len(checks) != 1:
        sys.exit("miter: expected one output check")
    checks[0]["connections"]["EN"] = [later]

    # INVARIANT FOR INDUCTION
    # An invariant line names the flops that may differ between the copies and the condition
    # under which they agree. Every other flop left by the merging must agree after the first
    # cycle. These checks make the miter inductive, so that k-induction can prove it.
    if invariant:
        held, _, condition = invariant.partition(" when ")
        signal, _, value = condition.partition("=")
        def own(bit):
            return [name.split(".", 1)[1] for name, _ in bit_names[bit] if name.startswith("gold.")]
        always = [(gold, gate) for gold, gate in pairs if held not in own(gold)]
        sometimes = [(gold, gate) for gold, gate in pairs if held in own(gold)]
        selected = names.get("gold." + signal)
        if selected is None:
            sys.exit(f"miter: no signal {signal}")

        def check(chosen, guard):
            agree = fresh()
            cell("$eq", {"A": [gold for gold, _ in chosen], "B": [gate for _, gate in chosen], "Y": [agree]},
                 {"A": "input", "B": "input", "Y": "output"},
                 A_SIGNED=0, B_SIGNED=0, A_WIDTH=len(chosen), B_WIDTH=len(chosen), Y_WIDTH=1)
            if guard is not None:
                relaxed = fresh()
                cell("$or", {"A": [guard], "B": [agree], "Y": [relaxed]},
                     {"A": "input", "B": "input", "Y": "output"},
                     A_SIGNED=0, B_SIGNED=0, A_WIDTH=1, B_WIDTH=1, Y_WIDTH=1)
                agree = relaxed
            cell("$assert", {"A": [agree], "EN": [later]}, {"A": "input", "EN": "input"})

        if always:
            check(always, None)
        if sometimes:
            outside = fresh()
            cell("$ne", {"A": selected, "B": list(format(int(value), f"0{len(selected)}b")[::-1]),
                         "Y": [outside]},
                 {"A": "input", "B": "input", "Y": "output"},
                 A_SIGNED=0, B_SIGNED=0, A_WIDTH=len(selected), B_WIDTH=len(selected), Y_WIDTH=1)
            check(sometimes, outside)
    (work / "tied.json").write_text(json.dumps(design))
    return width


def prove_miter(settings, work):
    read_sides(settings, work)
    result = subprocess.run(["yosys", "-q", "-l", "sides.log", "sides.ys"], cwd=work,
                            capture_output=True, text=True)
    if result.returncode != 0:
        return "no miter", result.stdout + result.stderr
    try:
        miter_script(settings, work)
    except SystemExit as stop:
        return "no miter", str(stop)
    result = subprocess.run(["yosys", "-q", "-l", "miter.log", "miter.ys"], cwd=work,
                            capture_output=True, text=True)
    if result.returncode != 0:
        return "no miter", result.stdout + result.stderr
    # The shape of a deep cone is found by recursion, which needs a larger stack.
    threading.stack_size(1 << 29)
    sys.setrecursionlimit(1 << 20)
    outcome = {}
    def tie():
        try:
            outcome["width"] = tie_power_up(work, settings["reset"], settings.get("invariant"))
        except SystemExit as stop:
            outcome["stop"] = str(stop)
    worker = threading.Thread(target=tie)
    worker.start()
    worker.join()
    if "width" not in outcome:
        return "no miter", outcome.get("stop", "")
    width = outcome["width"]
    mode = settings.get("mode", "prove")
    depth = settings.get("depth", "")
    (work / "miter.sby").write_text(
        "[options]\n"
        f"mode {mode}\n"
        + (f"depth {depth}\n" if depth else "")
        + "\n[engines]\n"
        f"{settings['engine']}\n\n"
        "[script]\n"
        "read_json tied.json\n"
        "prep -top miter\n\n"
        "[files]\n"
        "tied.json\n")
    result = subprocess.run(["sby", "-f", "miter.sby"], cwd=work, capture_output=True, text=True)
    status = (work / "miter" / "status").read_text().split()[0] if (work / "miter" / "status").is_file() else "ERROR"
    return ("equivalent" if status == "PASS" else "not proved"), \
        f"{width} flop bits tied at power-up, " + (work / "merged").read_text() + f"{result.stdout}{result.stderr}"


# The [miter] section holds one setting a line, its name first.
def miter_settings(config):
    settings = None
    for line in config.read_text().splitlines():
        line = line.strip()
        if line.startswith("["):
            settings = {} if line == "[miter]" else None if settings is None else settings
        elif settings is not None and line and not line.startswith("#"):
            key, _, value = line.partition(" ")
            settings[key] = value.strip()
    return settings


def prove(row, fault=None):
    work = run.WORK / "equivalence" / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    for part in ("rtl", "dv/sram", "dv/mutants/equivalence"):
        shutil.copytree(run.ROOT / part, work / "gold" / part)
    shutil.copytree(work / "gold" / "rtl", work / "gate" / "rtl")
    if not run.apply(fault or row, work / "gate"):
        return "line gone"
    config = HERE / f"{row['id']}.eqy"
    settings = miter_settings(config)
    if settings is not None:
        outcome, log = prove_miter(settings, work)
        (work / "prove.log").write_text(log)
        return outcome
    result = subprocess.run(["eqy", "-f", "-j", "3", str(config), "-d", "eqy"],
                            cwd=work, capture_output=True, text=True)
    (work / "eqy.log").write_text(result.stdout + result.stderr)
    return "equivalent" if result.returncode == 0 else "not proved"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*", help="row ids, default every row with a config")
    parser.add_argument("--fault", help="apply this row's fault under the config instead, "
                        "to show that the config can fail")
    args = parser.parse_args()

    header, *body = [line for line in run.TABLE.read_text().splitlines() if not line.startswith("#")]
    keys = header.split("\t")
    rows = {row["id"]: row for row in (dict(zip(keys, line.split("\t"))) for line in body)}
    ids = args.ids or sorted(path.stem for path in HERE.glob("*.eqy"))

    proved = 0
    for mutant in ids:
        started = time.time()
        fault = rows[args.fault] if args.fault else None
        outcome = prove(rows[mutant], fault)
        proved += outcome == "equivalent"
        shown = f"{mutant} with the fault of {args.fault}" if fault else mutant
        print(f"{shown}  {rows[mutant]['file']:24} {outcome}  in {time.time() - started:.0f} s")
    print(f"{proved} passed, {len(ids) - proved} failed")
    sys.exit(0 if proved == len(ids) else 1)


if __name__ == "__main__":
    main()
