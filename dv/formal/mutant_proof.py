#!/usr/bin/env python3

import fnmatch
import json
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
OUT = os.path.join(ROOT, "build", os.environ.get("MUTANT_PROOF_DIR", "formal"))
FF_CHECK = "select -assert-none t:$*dff* t:$dff %d t:$*latch* t:$mem*"
CLOCK_CHECK = "select -assert-none t:$dff %x:+[CLK] t:$dff %d w:clk %d"


class ProofError(Exception):
    pass


# TABLE ROW
def table_row(mutant):
    with open(TABLE) as table:
        header = table.readline().rstrip("\n").split("\t")
        for line in table:
            fields = line.rstrip("\n").split("\t")
            if fields[0] == mutant:
                return dict(zip(header, fields))
    raise ProofError(f"{mutant} is not a row of the mutant table")


def apply_mutation(row, rtl_dir):
    path = os.path.join(rtl_dir, os.path.relpath(row["file"], "rtl"))
    with open(path) as source:
        lines = source.readlines()
    recorded = int(row["line"])
    found = [n for n, text in enumerate(lines, 1) if row["old"] in text]
    if not found:
        raise ProofError(f"statement of {row['id']} not found in {row['file']}")
    nearest = min(found, key=lambda n: abs(n - recorded))
    lines[nearest - 1] = lines[nearest - 1].replace(row["old"], row["new"], 1)
    with open(path, "w") as source:
        source.writelines(lines)
    return nearest


# PROOF DESCRIPTION
def read_proof(mutant):
    path = os.path.join(ROOT, "dv", "formal", f"{mutant}.proof")
    if not os.path.exists(path):
        raise ProofError(f"no proof description dv/formal/{mutant}.proof")
    proof = {"instances": [], "connect": [], "internal": [], "differ": [],
             "depth": 3, "engine": "smtbmc yices"}
    with open(path) as text:
        for raw in text:
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            word, _, rest = line.partition(" ")
            args = rest.split()
            if word == "instance":
                proof["instances"].append((args[0], args[1]))
            elif word == "connect":
                proof["connect"].append((args[0], args[1], args[2:]))
            elif word == "internal":
                proof["internal"].extend(args)
            elif word == "differ":
                signal, _, condition = rest.partition(" when ")
                proof["differ"].append((signal.strip(), condition.strip()))
            elif word == "depth":
                proof["depth"] = int(args[0])
            elif word == "engine":
                proof["engine"] = rest
            else:
                raise ProofError(f"{path}: unknown line '{line}'")
    return proof


def yosys(script, log, cwd):
    with open(os.path.join(cwd, log), "w") as out:
        result = subprocess.run(["yosys", "-q", "-s", script], cwd=cwd, stdout=out,
                                stderr=subprocess.STDOUT)
    if result.returncode != 0:
        raise ProofError(f"yosys failed, see {os.path.join(cwd, log)}")


# The RAM macros are read as their simulation models, unmutated, because
# some units under proof keep tables in them.
def rtl_files(rtl_dir):
    with open(os.path.join(rtl_dir, "mhn_slice.f")) as listing:
        names = [line.strip() for line in listing if line.strip()]
    with open(os.path.join(ROOT, "dv", "ram", "ram_models.f")) as listing:
        models = [os.path.join(ROOT, line.strip()) for line in listing if line.strip()]
    return [os.path.join(rtl_dir, os.path.relpath(name, "rtl")) for name in names] + models


# PORTS OF EACH MODULE
def port_list(module, rtl_dir, work):
    script = os.path.join(work, f"ports_{module}.ys")
    listing = os.path.join(work, f"ports_{module}.txt")
    with open(script, "w") as out:
        out.write(f"read_verilog -defer -I{rtl_dir} {' '.join(rtl_files(rtl_dir))}\n")
        out.write(f"hierarchy -top {module}\n")
        out.write(f"tee -q -o {listing} portlist {module}\n")
    yosys(script, f"ports_{module}.log", work)
    ports = []
    with open(listing) as text:
        for line in text:
            match = re.match(r"(input|output|inout) \[(\d+):(\d+)\] (\S+)", line.strip())
            if match:
                width = abs(int(match.group(2)) - int(match.group(3))) + 1
                ports.append((match.group(1), width, match.group(4)))
    if not ports:
        raise ProofError(f"no ports read for {module}")
    return ports


# SIDE WRAPPER
# Each side instantiates the modules with the listed connections. Every other
# input is an input of the side and every output an output, named inst__port.
def side_wrapper(proof, ports):
    driven = {}
    for source, target, patterns in proof["connect"]:
        source_outputs = {name for direction, _, name in ports[source] if direction == "output"}
        matched = False
        for direction, _, name in ports[target]:
            if direction == "input" and name in source_outputs and \
                    any(fnmatch.fnmatchcase(name, pattern) for pattern in patterns):
                driven[(target, name)] = f"{source}__{name}"
                matched = True
        if not matched:
            raise ProofError(f"connect {source} {target}: no port matches")
    side_ports = []
    body = []
    wires = []
    for inst, module in proof["instances"]:
        connections = []
        for direction, width, name in ports[inst]:
            local = f"{inst}__{name}"
            if name in ("clk", "rst_n"):
                connections.append(f".{name}({name})")
                continue
            if direction == "inout":
                raise ProofError(f"{module} has an inout port")
            if direction == "input" and (inst, name) in driven:
                connections.append(f".{name}({driven[(inst, name)]})")
                continue
            side_ports.append((direction, width, local))
            connections.append(f".{name}({local})")
        body.append(f"  {module} {inst} (\n    " + ",\n    ".join(connections) + "\n  );\n")
    for (target, name), source in driven.items():
        if not any(port[2] == source for port in side_ports):
            width = next(w for d, w, n in ports[source.split("__")[0]] if n == name)
            wires.append(f"  wire [{width - 1}:0] {source};\n")
    text = "module side (\n  input wire clk,\n  input wire rst_n"
    for direction, width, name in side_ports:
        text += f",\n  {direction} wire [{width - 1}:0] {name}"
    text += "\n);\n" + "".join(wires) + "".join(body) + "endmodule\n"
    return text


# Each side is flattened and its flip-flops are turned into inputs (.q) and
# outputs (.d), so that the harness holds the state of both sides.
def build_side(label, rtl_dir, work):
    script = os.path.join(work, f"{label}.ys")
    with open(script, "w") as out:
        out.write(f"read_verilog -defer -I{rtl_dir} {' '.join(rtl_files(rtl_dir))} side.v\n")
        out.write("prep -top side\nflatten\nmemory_map\nopt_clean\n")
        out.write(f"{FF_CHECK}\n")
        out.write(f"{CLOCK_CHECK}\n")
        out.write(f"tee -q -o {label}_flops.txt select -count t:$dff\n")
        out.write("design -save flat\nopt_merge -share_all\n")
        out.write(f"tee -q -o {label}_merged.txt select -count t:$dff\ndesign -load flat\n")
        out.write("expose -evert-dff t:$dff\nopt_clean\n")
        out.write("select -assert-none t:$dff\n")
        out.write(f"rename side {label}_side\n")
        out.write(f"write_json {label}.json\n")
        out.write(f"write_rtlil {label}.il\n")
    yosys(script, f"{label}.log", work)
    with open(os.path.join(work, f"{label}.json")) as text:
        module = json.load(text)["modules"][f"{label}_side"]
    ports = []
    aliases = {}
    for name, port in module["ports"].items():
        ports.append((port["direction"], len(port["bits"]), name))
        bits = tuple(port["bits"])
        if name.endswith(".d") and all(isinstance(bit, int) for bit in bits):
            aliases.setdefault(bits, []).append(name[:-2])
    groups = sorted(sorted(names) for names in aliases.values())
    grouped = {name for names in groups for name in names}
    groups += [[name[:-2]] for direction, _, name in ports
               if name.endswith(".d") and name[:-2] not in grouped]
    counts = []
    for name in (f"{label}_flops.txt", f"{label}_merged.txt"):
        with open(os.path.join(work, name)) as text:
            counts.append(int(text.read().split()[0]))
    # Flip-flops with the same next value are held as one register, which
    # would make two of them without reset start equal.
    if counts[0] != counts[1]:
        print(f"{label}: {counts[0] - counts[1]} flip-flops share their next value with another")
    return sorted(ports), sorted(groups)


# HARNESS
# A register pair that must stay equal is one register read by both sides,
# and the harness asserts that both sides compute the same next value. Only
# the registers that a differ line names are held once per side.
def harness(ports, groups, proof):
    inputs = [(w, n) for d, w, n in ports if d == "input" and "__" in n and not n.endswith(".q")]
    outputs = [(w, n) for d, w, n in ports if d == "output" and "__" in n and not n.endswith((".c", ".d"))]
    widths = {n[:-2]: w for d, w, n in ports if n.endswith(".q")}
    registers = [(widths[names[0]], names[0]) for names in groups]
    members = {names[0]: names for names in groups}
    if not registers:
        raise ProofError("no registers found")
    excused = {}
    signals = {}
    for width, name in inputs:
        signals[name.replace("__", ".", 1)] = name
    for k, (width, name) in enumerate(registers):
        for alias in members[name]:
            signals[alias] = f"gold_state_{k}"
    for k, (width, name) in enumerate(outputs):
        signals[name.replace("__", ".", 1)] = f"gold_out_{k}"

    def condition(text):
        def replace(match):
            if match.group(0) not in signals:
                raise ProofError(f"unknown signal {match.group(0)} in '{text}'")
            return signals[match.group(0)]
        return re.sub(r"[A-Za-z_][A-Za-z0-9_]*(\.[A-Za-z_][A-Za-z0-9_\[\]]*)+", replace, text)

    for name, when in proof["differ"]:
        if name not in signals or signals[name] == name.replace(".", "__", 1):
            raise ProofError(f"differ {name} is neither an output nor a register")
        excused[name] = f"({condition(when)})" if when else "1'b1"
        for names in groups:
            if name in names:
                excused[names[0]] = excused[name]
    for name in proof["internal"]:
        if name.replace(".", "__", 1) not in [n for _, n in outputs]:
            raise ProofError(f"internal {name} is not an output")

    lines = ["module harness (\n  input wire clk,\n  input wire rst_n"]
    for width, name in inputs:
        lines.append(f",\n  input wire [{width - 1}:0] {name}")
    lines.append("\n);\n")
    lines.append("  reg init = 1'b1;\n  always @(posedge clk) init <= 1'b0;\n")
    for label in ("gold", "gate"):
        for k, (width, name) in enumerate(registers):
            lines.append(f"  wire [{width - 1}:0] {label}_next_{k};\n")
        for k, (width, name) in enumerate(outputs):
            lines.append(f"  wire [{width - 1}:0] {label}_out_{k};\n")
    for k, (width, name) in enumerate(registers):
        lines.append(f"  reg [{width - 1}:0] gold_state_{k};  // {' '.join(members[name])}\n")
        if name in excused:
            lines.append(f"  reg [{width - 1}:0] gate_state_{k};\n")
            lines.append(f"  always @(posedge clk) gate_state_{k} <= gate_next_{k};\n")
        else:
            lines.append(f"  wire [{width - 1}:0] gate_state_{k} = gold_state_{k};\n")
        lines.append(f"  always @(posedge clk) gold_state_{k} <= gold_next_{k};\n")
    for label in ("gold", "gate"):
        connections = [".clk(clk)", ".rst_n(rst_n)"]
        connections += [f".{name}({name})" for _, name in inputs]
        for k, (width, name) in enumerate(registers):
            for alias in members[name]:
                connections.append(f".\\{alias}.q ({label}_state_{k})")
            connections.append(f".\\{name}.d ({label}_next_{k})")
        for k, (width, name) in enumerate(outputs):
            connections.append(f".{name}({label}_out_{k})")
        lines.append(f"  {label}_side {label} (\n    " + ",\n    ".join(connections) + "\n  );\n")

    lines.append("  always @(*) begin\n    if (init) begin\n      assume (!rst_n);\n")
    for k, (width, name) in enumerate(registers):
        if name in excused:
            lines.append(f"      assume (gold_state_{k} == gate_state_{k});\n")
    lines.append("    end\n")
    for k, (width, name) in enumerate(registers):
        if name in excused:
            lines.append(f"    assert ({excused[name]} || gold_state_{k} == gate_state_{k});  // {name}\n")
        else:
            lines.append(f"    assert (gold_next_{k} == gate_next_{k});  // {name}\n")
    for k, (width, name) in enumerate(outputs):
        dotted = name.replace("__", ".", 1)
        if dotted in proof["internal"]:
            continue
        guard = f"{excused[dotted]} || " if dotted in excused else ""
        lines.append(f"    assert ({guard}gold_out_{k} == gate_out_{k});  // {dotted}\n")
    lines.append("  end\nendmodule\n")
    return "".join(lines), len(registers)


def run(mutant):
    start = time.time()
    row = table_row(mutant)
    proof = read_proof(mutant)
    work = os.path.join(OUT, mutant)
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for label in ("gold", "gate"):
        shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(work, label, "rtl"))
    line = apply_mutation(row, os.path.join(work, "gate", "rtl"))
    print(f"{mutant}: {row['file']} line {line}: '{row['old']}' -> '{row['new']}'")

    with ThreadPoolExecutor(max_workers=2) as pool:
        jobs = {inst: pool.submit(port_list, module, os.path.join(work, "gold", "rtl"), work)
                for inst, module in proof["instances"]}
        ports = {inst: job.result() for inst, job in jobs.items()}
    with open(os.path.join(work, "side.v"), "w") as out:
        out.write(side_wrapper(proof, ports))
    with ThreadPoolExecutor(max_workers=2) as pool:
        jobs = {label: pool.submit(build_side, label, os.path.join(work, label, "rtl"), work)
                for label in ("gold", "gate")}
        sides = {label: job.result() for label, job in jobs.items()}
    if sides["gold"] != sides["gate"]:
        raise ProofError("the ports and registers of the two sides do not pair up by name")
    text, register_count = harness(sides["gold"][0], sides["gold"][1], proof)
    status = prove(work, "miter", text, proof)

    # The same miter without its differ and internal lines must fail, or the
    # mutation never reached the proof.
    strict = dict(proof, differ=[], internal=[])
    control = prove(work, "strict", harness(sides["gold"][0], sides["gold"][1], strict)[0], strict)
    seconds = int(time.time() - start)
    print(f"{mutant}: {register_count} registers, miter {status}, "
          f"miter without exceptions {control} (must be FAIL), {seconds} s (logs in {work})")
    return status == "PASS" and control == "FAIL"


def prove(work, name, text, proof):
    with open(os.path.join(work, f"{name}.sv"), "w") as out:
        out.write(text)
    with open(os.path.join(work, f"{name}.sby"), "w") as out:
        out.write(f"[options]\nmode prove\ndepth {proof['depth']}\n\n")
        out.write(f"[engines]\n{proof['engine']}\n\n")
        out.write("[script]\nread_rtlil gold.il\nread_rtlil gate.il\n"
                  f"read -formal {name}.sv\nprep -flatten -top harness\n\n")
        out.write(f"[files]\ngold.il\ngate.il\n{name}.sv\n")
    result = subprocess.run(["sby", "-f", f"{name}.sby"], cwd=work, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True)
    with open(os.path.join(work, f"{name}.log"), "w") as out:
        out.write(result.stdout)
    status = "ERROR"
    failed = set()
    for log_line in result.stdout.splitlines():
        match = re.search(r"DONE \((\w+), rc=", log_line)
        if match:
            status = match.group(1)
        match = re.search(rf"failed assertion .* at {name}\.sv:(\d+)\.", log_line)
        if match:
            failed.add(text.splitlines()[int(match.group(1)) - 1].split("// ")[-1])
    if failed:
        print(f"{name}: failed assertions on {' '.join(sorted(failed))}")
    return status


def main():
    if len(sys.argv) < 2:
        print("usage: mutant_proof.py <mutant id> [<mutant id> ...]")
        return 2
    failed = []
    for mutant in sys.argv[1:]:
        try:
            if not run(mutant):
                failed.append(mutant)
        except ProofError as error:
            print(f"{mutant}: {error}")
            failed.append(mutant)
    if failed:
        print(f"not proved: {' '.join(failed)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
