#!/usr/bin/env python3
"""Reset check of a synthesized unit in Icarus: flops start unknown, inputs idle, and
every control output must be known from the first cycle after reset is released. A
payload output named with --payload may be unknown while its valid output is low."""
import argparse
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), '..'))
PORT = re.compile(r'^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;')


def read_ports(netlist, top):
    ports = []
    inside = False
    with open(netlist) as handle:
        for text in handle:
            if re.match(rf'^module\s+{top}\s*\(', text):
                inside = True
            elif inside and text.startswith('endmodule'):
                break
            elif inside and (match := PORT.match(text)):
                direction, msb, lsb, name = match.groups()
                width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
                ports.append((direction, name, width))
    if not ports:
        sys.exit(f'gl: no ports of module {top} found in {netlist}')
    return ports


def write_bench(path, top, ports, clock, reset, cycles, payloads):
    lines = ['`timescale 1ps/1ps', 'module tb_gl_reset;', '  integer cycle;', '  integer errors;']
    for direction, name, width in ports:
        kind = 'reg' if direction == 'input' else 'wire'
        lines.append(f'  {kind} [{width - 1}:0] {name};')
    lines.append(f'  {top} dut (')
    lines.append(',\n'.join(f'      .{name}({name})' for _, name, _ in ports))
    lines.append('  );')
    lines.append(f'  always #1189 {clock} = ~{clock};')
    lines.append('  initial begin')
    lines.append('    errors = 0;')
    for direction, name, width in ports:
        if direction == 'input' and name != reset:
            lines.append(f'    {name} = 0;')
    lines.append(f'    {reset} = 1\'b0;')
    lines.append(f'    repeat (8) @(posedge {clock});')
    lines.append(f'    @(negedge {clock}) {reset} = 1\'b1;')
    lines.append(f'    for (cycle = 1; cycle <= {cycles}; cycle = cycle + 1) begin')
    lines.append(f'      @(negedge {clock});')
    for direction, name, width in ports:
        if direction == 'output':
            known = f' && {payloads[name]} === 1\'b1' if name in payloads else ''
            lines.append(f'      if (^{name} === 1\'bx{known}) begin')
            lines.append(f'        if (errors < 50) $display("unknown output {name} = %h in cycle %0d '
                         f'after reset", {name}, cycle);')
            lines.append('        errors = errors + 1;')
            lines.append('      end')
    lines.append('    end')
    lines.append(f'    $display("gl reset check {top}: %0d cycles, %0d unknown output samples", '
                 f'{cycles}, errors);')
    lines.append('    $finish;')
    lines.append('  end')
    lines.append('endmodule')
    with open(path, 'w') as handle:
        handle.write('\n'.join(lines) + '\n')


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('--netlist', required=True)
    parser.add_argument('--top', required=True)
    parser.add_argument('--out', required=True)
    parser.add_argument('--clock', default='clk')
    parser.add_argument('--reset', default='rst_n')
    parser.add_argument('--cycles', type=int, default=2000)
    parser.add_argument('--payload', action='append', default=[], metavar='DATA:VALID',
                        help='output DATA may be unknown while output VALID is low')
    args = parser.parse_args()
    payloads = dict(pair.split(':', 1) for pair in args.payload)

    flow = os.environ.get('FLOW_HOME', '/opt/orfs/flow')
    cells = sorted(glob.glob(os.path.join(flow, 'platforms/asap7/verilog/stdcell/*RVT*.v')))
    cells.append(os.path.join(flow, 'platforms/asap7/verilog/stdcell/empty.v'))
    if len(cells) < 2:
        sys.exit('gl: ASAP7 cell models not found')
    os.makedirs(args.out, exist_ok=True)
    bench = os.path.join(args.out, 'tb_gl_reset.v')
    ports = read_ports(args.netlist, args.top)
    outputs = {name for direction, name, _ in ports if direction == 'output'}
    for data, valid in payloads.items():
        if data not in outputs or valid not in outputs:
            sys.exit(f'gl: payload pair {data}:{valid} names no output of {args.top}')
    write_bench(bench, args.top, ports, args.clock, args.reset, args.cycles, payloads)
    image = os.path.join(args.out, 'tb_gl_reset.vvp')
    macros = os.path.join(ROOT, 'dv', 'gl', 'scv_gl_macros.v')
    subprocess.run(['iverilog', '-g2012', '-gno-specify', '-o', image, '-s', 'tb_gl_reset', bench,
                    args.netlist, macros, *cells], check=True)
    result = subprocess.run(['vvp', '-n', image], capture_output=True, text=True, timeout=3600)
    print(result.stdout, end='')
    summary = re.search(r'gl reset check \S+: (\d+) cycles, (\d+) unknown', result.stdout)
    if result.returncode != 0 or not summary:
        sys.exit(f'gl: simulation of {args.top} did not finish: {result.stderr.strip()[-300:]}')
    return 1 if int(summary.group(2)) else 0


if __name__ == '__main__':
    sys.exit(main())
