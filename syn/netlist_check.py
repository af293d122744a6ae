import argparse
import re
import resource
import subprocess
import sys
import tempfile
import time
from pathlib import Path

CELL_MODELS = "platforms/asap7/verilog/stdcell"
RESET = re.compile(r"rst\w*n[io]?$")


def top_ports(netlist, top):
    text = netlist.read_text()
    start = re.search(rf"^module {re.escape(top)}\b", text, re.M)
    if not start:
        raise SystemExit(f"no module {top} in {netlist}")
    body = text[start.start():text.index("endmodule", start.start())]
    ports = []
    for direction, msb, lsb, name in re.findall(
            r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\\?\S+?)\s*;", body, re.M):
        width = int(msb) - int(lsb) + 1 if msb else 1
        ports.append((direction, name, width))
    if not ports:
        raise SystemExit(f"no ports parsed for {top}")
    return ports


def peak_gb():
    return resource.getrusage(resource.RUSAGE_CHILDREN).ru_maxrss / 2**20


def random_value(width):
    words = (width + 31) // 32
    return "{" + ", ".join(["$urandom"] * words) + "}"


def testbench(top, ports, reset_cycles, cycles, seed, idle=()):
    inputs = [(name, width) for direction, name, width in ports if direction == "input"]
    outputs = [(name, width) for direction, name, width in ports if direction == "output"]
    resets = [name for name, _ in inputs if RESET.search(name)]
    quiet = [(name, width) for name, width in inputs if name in idle]
    data = [(name, width) for name, width in inputs
            if name != "clk_i" and name not in resets and name not in idle]
    if "clk_i" not in [name for name, _ in inputs] or not resets:
        raise SystemExit(f"{top}: no clk_i or no reset port")

    lines = ["`timescale 1ns/10ps", "module netlist_check_tb;", "  reg clk_i = 1'b0;"]
    lines += [f"  reg {name} = 1'b0;" for name in resets]
    lines += [f"  reg [{width - 1}:0] {name};" for name, width in data]
    lines += [f"  reg [{width - 1}:0] {name} = '0;" for name, width in quiet]
    lines += [f"  wire [{width - 1}:0] {name};" for name, width in outputs]
    lines += [f"  integer known_{index} = -1;" for index in range(len(outputs))]
    lines += ["  integer cycle;", "  integer seed;"]
    connections = ",\n".join(f"    .{name}({name})" for _, name, _ in ports)
    lines += [f"  {top} dut (\n{connections}\n  );", "", "  always #1.506 clk_i = ~clk_i;", ""]

    # inputs change and outputs are sampled at the falling edge
    lines += ["  initial begin", f"    seed = {seed};", "    void'($urandom(seed));"]
    lines += [f"    for (cycle = 0; cycle < {reset_cycles + cycles}; cycle = cycle + 1) begin",
              "      @(negedge clk_i);"]
    lines += [f"      {name} = {random_value(width)};" for name, width in data]
    lines += [f"      if (cycle == {reset_cycles}) begin"]
    lines += [f"        {name} = 1'b1;" for name in resets]
    lines += ["      end"]
    lines += [f"      if (cycle == {reset_cycles}) begin"]
    for index, (name, width) in enumerate(outputs):
        lines.append(f"        if (^{name} === 1'bx) $display(\"x_at_release {name}\");")
    lines += ["      end"]
    for index, (name, width) in enumerate(outputs):
        lines.append(f"      if (^{name} === 1'bx) known_{index} = -1;"
                     f" else if (known_{index} < 0) known_{index} = cycle;")
    lines += ["    end"]
    for index, (name, width) in enumerate(outputs):
        lines.append(f"    $display(\"known_from {name} {width} %0d\", known_{index});")
    lines += ["    $finish;", "  end", "endmodule", ""]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist", type=Path)
    parser.add_argument("top")
    parser.add_argument("--flow-home", type=Path, required=True)
    parser.add_argument("--reset-cycles", type=int, default=4)
    parser.add_argument("--cycles", type=int, default=200)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--idle", nargs="*", default=[], help="inputs held at 0, such as an idle bus")
    parser.add_argument("--known", nargs="*", default=[],
                        help="outputs that must be known from reset release to the end of the run")
    parser.add_argument("--work", type=Path, help="folder for the bench and the compiled image")
    parser.add_argument("--no-models", action="store_true",
                        help="the netlist carries its own cell logic (syn/netlist_cells.py)")
    args = parser.parse_args()

    ports = top_ports(args.netlist, args.top)
    names = {name for _, name, _ in ports}
    missing = sorted(set(args.idle + args.known) - names)
    if missing:
        raise SystemExit(f"{args.top} has no port {', '.join(missing)}")
    models = []
    if not args.no_models:
        models = sorted((args.flow_home / CELL_MODELS).glob("*RVT*.v"))
        models.append(args.flow_home / CELL_MODELS / "empty.v")
    with tempfile.TemporaryDirectory() as scratch:
        work = args.work or Path(scratch)
        work.mkdir(parents=True, exist_ok=True)
        bench = work / "netlist_check_tb.v"
        bench.write_text(testbench(args.top, ports, args.reset_cycles, args.cycles, args.seed,
                                   args.idle))
        image = work / "netlist_check.vvp"
        start = time.time()
        build = subprocess.run(["iverilog", "-g2012", "-o", str(image), "-s", "netlist_check_tb",
                                str(bench), str(args.netlist)] + [str(model) for model in models],
                               capture_output=True, text=True)
        if build.returncode != 0:
            raise SystemExit(f"iverilog failed ({build.returncode}):\n{build.stderr[-4000:]}")
        print(f"iverilog: {time.time() - start:.0f} s, peak {peak_gb():.2f} GB", flush=True)
        start = time.time()
        run = subprocess.run(["vvp", "-n", str(image)], capture_output=True, text=True)
        if run.returncode != 0:
            raise SystemExit(f"vvp failed ({run.returncode}):\n{run.stderr[-4000:]}")
        out = run.stdout
        print(f"vvp: {time.time() - start:.0f} s, peak so far {peak_gb():.2f} GB", flush=True)

    # an output counts as known once it stays known to the end of the run
    at_release = [line.split()[1] for line in out.splitlines() if line.startswith("x_at_release")]
    known = [line.split()[1:] for line in out.splitlines() if line.startswith("known_from")]
    if len(known) != sum(direction == "output" for direction, _, _ in ports):
        raise SystemExit(f"simulation gave no result for every output:\n{out}")
    late = []
    for name, _, cycle in known:
        cycle = int(cycle)
        if cycle < 0:
            late.append(f"{name} (never known)")
        elif name in args.known and cycle > args.reset_cycles:
            late.append(f"{name} (known from cycle {cycle - args.reset_cycles} after release)")
        elif cycle - args.reset_cycles > args.cycles // 2:
            late.append(f"{name} (known from cycle {cycle - args.reset_cycles} after release)")
    print(f"{args.top}: {len(known)} outputs, {len(at_release)} with unknown bits when reset "
          f"is released, {len(late)} known too late or never in {args.cycles} cycles")
    for name in at_release:
        print(f"  unknown at release: {name}")
    for name, width, cycle in known:
        print(f"  {name} [{width}]: known from cycle {int(cycle) - args.reset_cycles} after release"
              if int(cycle) >= 0 else f"  {name} [{width}]: never known")
    for entry in late:
        print(f"  unknown late: {entry}")
    sys.exit(1 if late else 0)


if __name__ == "__main__":
    main()
