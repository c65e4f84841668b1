#!/usr/bin/env python3
"""usage: wrap.py RTL_FILE OUT_FILE NETLIST[:PORT] .."""
import re
import sys

# Control outputs must be known in every cycle after reset. Data outputs may carry x while
# they are not qualified.
CONTROL_NAME = re.compile(
    r"(valid|ready|req|ack|busy|eligible|change|link_up|restart|resume|retrain|irq|pslverr|"
    r"fault|done)")
# Registers that synthesis built with a synchronous set or clear.
RESET_REGISTER = re.compile(r"\$_SDFFC?E?_")
# A macro column of the RAM wrapper, named by its place in the RTL.
MACRO = re.compile(r"^\s*RM_IHPSG13_2P_(\d+)x(\d+)_c2_bm_bist\s+\\(\S+)\.g_column\[(\d+)\]"
                   r"\.g_used\.g_sram\.u_sram\s+\(", re.M)
COLUMN_BITS = 32
# Instance name of the fault module that the testbench builds bind into every RAM wrapper
FAULT_INSTANCE = "u_fault"


def header(rtl_text):
    match = re.search(r"^module\s+(\w+)", rtl_text, re.M)
    if not match:
        sys.exit("no module in the RTL file")
    depth = 0
    for index in range(match.start(), len(rtl_text)):
        char = rtl_text[index]
        if char == "(":
            depth += 1
        elif char == ")":
            depth -= 1
            if depth == 0 and rtl_text[index + 1:].lstrip().startswith(";"):
                end = rtl_text.index(";", index) + 1
                return match.group(1), rtl_text[match.start():end]
    sys.exit("no end of the port list in the RTL file")


def ports(netlist_text, top):
    module = re.search(r"^module\s+(\\\S+|\w+)\s*\(.*?\);(.*?)^endmodule", netlist_text, re.M | re.S)
    if not module or module.group(1).lstrip("\\") != top:
        sys.exit(f"netlist has no module {top}")
    found = []
    for direction, name in re.findall(r"^\s*(input|output)\s+(?:\[[^\]]*\]\s*)?(\\\S+|\w+)\s*;",
                                      module.group(2), re.M):
        found.append((direction, name.lstrip("\\")))
    registers = re.findall(r"^\s*\w+\s+\\(\S*" + RESET_REGISTER.pattern + r"\S*)\s+\(", module.group(2), re.M)
    rams = {}
    for depth, width, scope, column in MACRO.findall(module.group(2)):
        rams.setdefault(scope, {})[int(column)] = (int(depth), int(width))
    return found, registers, rams


def ram_scopes(rams):
    """Named blocks that stand in for the RAM wrappers of the RTL and the fault module bound
    into each, so that the testbench can still call pc_ram_flip on them. The flip goes to the
    macro model inside the netlist."""
    tree = {}
    for scope in rams:
        # A named block cannot carry a generate index, so such a RAM takes no flips here.
        if "[" in scope:
            continue
        node = tree
        for name in scope.split("."):
            node = node.setdefault(name, {})
        node[None] = scope
    lines = []

    def walk(node, indent):
        for name, child in node.items():
            if name is None:
                continue
            lines.append(f"{indent}if (1) begin : {name}")
            if None in child:
                scope = child[None]
                columns = rams[scope]
                last = max(columns)
                depth = columns[0][0]
                width = last * COLUMN_BITS + columns[last][1]
                lines.append(f"{indent}  if (1) begin : {FAULT_INSTANCE}")
                lines.append(f"{indent}    function automatic int pc_ram_flip(input int address, input int bit_index);")
                lines.append(f"{indent}      if (address < 0 || address >= {depth} || bit_index < 0 || bit_index >= {width}) return -1;")
                lines.append(f"{indent}      case (bit_index / {COLUMN_BITS})")
                for column in sorted(columns):
                    path = f"g_gate.u_gate.\\{scope}.g_column[{column}].g_used.g_sram.u_sram "
                    lines.append(f"{indent}        {column}: {path}.flip_bit(address, bit_index % {COLUMN_BITS});")
                lines.append(f"{indent}        default: return -1;")
                lines.append(f"{indent}      endcase")
                lines.append(f"{indent}      return 0;")
                lines.append(f"{indent}    endfunction")
                lines.append(f"{indent}  end")
            walk(child, indent + "  ")
            lines.append(f"{indent}end")

    walk(tree, "  ")
    return lines


def port_ref(name):
    return name if re.fullmatch(r"\w+", name) else "\\" + name + " "


def main():
    if len(sys.argv) < 4:
        sys.exit(__doc__)
    rtl_file, out_file = sys.argv[1:3]

    # The wrapper keeps the RTL header as it is, so the testbench instantiates it unchanged.
    top, top_header = header(open(rtl_file).read())
    has_port_parameter = re.search(r"parameter\s+int\s+PORT\b", top_header) is not None
    out = []
    blocks = []
    for index, item in enumerate(sys.argv[3:]):
        path, _, port = item.partition(":")
        text = open(path).read()
        port_list, registers, rams = ports(text, top)
        gate = f"{top}__gate{port or index}"
        out.append(re.sub(r"^module\s+" + top + r"\b", "module " + gate, text, count=1, flags=re.M))
        blocks.append((port, gate, port_list, registers, rams))
    if has_port_parameter and any(port == "" for port, *_ in blocks):
        sys.exit(f"{top} has a PORT parameter: give the PORT of every netlist")
    if any(block[4] != blocks[0][4] for block in blocks):
        sys.exit(f"the netlists of {top} differ in their SRAM macros")

    body = [top_header, ""]
    for count, (port, gate, port_list, registers, _) in enumerate(blocks):
        keyword = "if" if count == 0 else "end else if"
        condition = f"PORT == {port}" if has_port_parameter else "1"
        body.append(f"  {keyword} ({condition}) begin : g_gate")
        connections = ",\n".join(f"        .{port_ref(name)}({name})" for _, name in port_list)
        body.append(f"    {gate} u_gate (\n{connections}\n    );")
        controls = [name for direction, name in port_list
                    if direction == "output" and CONTROL_NAME.search(name.split(".")[-1])]
        body.append(f"    localparam int NREG = {max(len(registers), 1)};")
        body.append(f"    localparam int NCTL = {max(len(controls), 1)};")
        body.append("    wire [NREG-1:0] reg_q;")
        body.append("    wire [NCTL-1:0] control_known;")
        body.append("    string reg_name[NREG];")
        body.append("    string control_name[NCTL];")
        if not registers:
            body.append("    assign reg_q = '0;")
        for bit, name in enumerate(registers):
            body.append(f"    assign reg_q[{bit}] = u_gate.\\{name} .Q;")
        if not controls:
            body.append("    assign control_known = '1;")
        for bit, name in enumerate(controls):
            body.append(f"    assign control_known[{bit}] = !$isunknown({name});")
        body.append("    initial begin")
        for bit, name in enumerate(registers):
            body.append(f'      reg_name[{bit}] = "{name}";')
        for bit, name in enumerate(controls):
            body.append(f'      control_name[{bit}] = "{name}";')
        body.append("    end")
        body.append(CHECKS)
    body.append("  end else begin : g_gate")
    body.append(f'    initial $fatal(1, "no netlist of {top} for this PORT");')
    body.append("  end")
    scopes = ram_scopes(blocks[0][4])
    if scopes:
        body.append("")
        body.append("  // FAULT INJECTION")
        body.extend(scopes)
    body.append("endmodule")
    out.append("\n".join(body) + "\n")
    with open(out_file, "w") as handle:
        handle.write("\n".join(out))


CHECKS = """
    // X CHECKS
    // Both flags are two-state and start at 0, so they need no reset of their own.
    bit reset_seen;
    bit reset_done;
    always @(posedge clk) begin
      if (rst_n === 1'b0) begin
        reset_seen <= 1'b1;
      end else if (reset_seen && rst_n === 1'b1) begin
        reset_done <= 1'b1;
        if (!reset_done) begin
          for (int i = 0; i < NREG; i++) begin
            if ($isunknown(reg_q[i])) $error("register %s is unknown after reset", reg_name[i]);
          end
        end
        for (int i = 0; i < NCTL; i++) begin
          if (!control_known[i]) $error("control output %s is unknown", control_name[i]);
        end
      end
    end"""

if __name__ == "__main__":
    main()
