#!/usr/bin/env python3
"""Write the equivalence miter of a mutant row, ID_miter.sv, beside this script.

usage: python3 gen_miter.py ID...

The ports, registers and memories of the module are read from the current RTL
with Yosys (read_slang, proc, flatten), so a regenerated miter follows every
register that was added or renamed. The fault's own register and the relation
it keeps to the original are written by hand in ROWS below.
"""

import json
import os
import re
import subprocess
import sys
import tempfile

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.normpath(os.path.join(HERE, "..", "..", ".."))

FLOP_TYPES = {
    "$dff", "$dffe", "$adff", "$adffe", "$aldff", "$aldffe", "$sdff", "$sdffe",
    "$sdffce", "$dffsr", "$dffsre",
}

# rows: module, sources, parameters, ram wrapper replaced by a stand-in
# without contents, registers whose reset value the fault changes, registers
# left out of the equal-state helpers, and the helpers that replace them.
# A row may also name preprocessor defines, and the low bits of the ram data
# that the copies must agree on when the fault changes only the others.
ROWS = {
    "M01": {
        "top": "aw_line_rx",
        "sources": [
            "rtl/feed/aw_line_rx.v",
            "rtl/feed/aw_line_rx_cell.v",
            "rtl/feed/aw_line_rx_csum.v",
        ],
        "params": [],
        "ram": None,
        "reset_differs": [],
        "unequal": ["rx_msg_last_q"],
        "helpers": [
            "  // the mutant loads the last message index at every header beat but the",
            "  // count beat, so it holds a stale index in the first message beat (8)",
            "  // and the right one from beat 9 on. In beat 8 the index is compared only",
            "  // with message index 0, and every loaded index ends in binary 11, so",
            "  // both compares agree. took marks a beat taken since the last reset,",
            "  // which acts at once on the flops with an asynchronous reset.",
            "  reg took_q = 1'b0;",
            "  wire [7:0] count_last = {u_orig.rx_f_mcnt[5:0], 2'b00} - 8'd1;",
            "  wire took = took_q && rst_n;",
            "",
            "  always @(posedge clk) begin",
            "    if (!rst_n) begin",
            "      took_q <= 1'b0;",
            "    end else if (s_tvalid && s_tready_orig) begin",
            "      took_q <= 1'b1;",
            "    end",
            "  end",
            "",
            "  always @(*) begin",
            "    if (!first_q) begin",
            "      assert (u_orig.rx_beat_q == 8'd0 || u_orig.rx_beat_q == u_orig.rx_beat_s1 + 8'd1 ||",
            "          (u_orig.rx_beat_q == 8'hff && u_orig.rx_beat_s1 == 8'hff));",
            "      assert (took || u_orig.rx_beat_q == 8'd0);",
            "      assert (!u_orig.rx_vld_s1 || took);",
            "      assert (!took || !(u_orig.rx_beat_s1 >= 8'd8 ||",
            "          (u_orig.rx_beat_s1 == 8'd7 && !u_orig.rx_vld_s1)) ||",
            "          u_orig.rx_msg_last_q == count_last);",
            "      assert (!((u_orig.rx_beat_s1 >= 8'd9 && (u_orig.rx_vld_s1 || u_orig.rx_beat_q != 8'd0)) ||",
            "          (u_orig.rx_beat_s1 == 8'd8 && !u_orig.rx_vld_s1 && u_orig.rx_beat_q != 8'd0)) ||",
            "          u_orig.rx_msg_last_q == u_mut.rx_msg_last_q);",
            "      assert (!took || (u_orig.rx_beat_s1 == 8'd0 && u_orig.rx_vld_s1) ||",
            "          u_mut.rx_msg_last_q[1:0] == 2'b11);",
            "    end",
            "  end",
        ],
    },
    "M08": {
        "top": "aw_pkt_lists",
        "sources": [
            "rtl/feed/aw_pkt_lists.v",
            "rtl/feed/aw_pkt_release.v",
            "rtl/feed/aw_pkt_desc.v",
            "rtl/feed/aw_pkt_held.v",
            "rtl/feed/aw_pkt_link_fwd.v",
            "rtl/feed/aw_pkt_queue.v",
            "rtl/feed/aw_pkt_order.v",
            "rtl/common/aw_fifo.v",
        ],
        "params": [("BUF_CELLS", 4096)],
        "ram": {
            "module": "aw_ram_1r1w",
            "source": "rtl/common/aw_ram_1r1w.v",
            "read": ("rd_en", "rd_addr", "rd_data"),
            "write": ("wr_en", "wr_addr", "wr_data"),
        },
        "reset_differs": ["p1_chan_q"],
        "unequal": ["p1_chan_q"],
        "helpers": [
            "  // the mutant resets the channel of the second pop cycle to all ones.",
            "  // The channel is loaded with every pop and read only while p1_valid_q is",
            "  // set, so the copies agree on it whenever it is read.",
            "  always @(*) begin",
            "    assert (!u_orig.p1_valid_q || u_orig.p1_chan_q == u_mut.p1_chan_q);",
            "  end",
        ],
    },
    "M39": {
        "top": "aw_pkt_lists",
        "sources": [
            "rtl/feed/aw_pkt_lists.v",
            "rtl/feed/aw_pkt_release.v",
            "rtl/feed/aw_pkt_desc.v",
            "rtl/feed/aw_pkt_held.v",
            "rtl/feed/aw_pkt_link_fwd.v",
            "rtl/feed/aw_pkt_queue.v",
            "rtl/feed/aw_pkt_order.v",
            "rtl/common/aw_fifo.v",
        ],
        "params": [("BUF_CELLS", 4096)],
        "ram": {
            "module": "aw_ram_1r1w",
            "source": "rtl/common/aw_ram_1r1w.v",
            "read": ("rd_en", "rd_addr", "rd_data"),
            "write": ("wr_en", "wr_addr", "wr_data"),
        },
        "reset_differs": ["c_cells_q"],
        "unequal": ["c_cells_q"],
        "helpers": [
            "  // the mutant resets the cell count of stage c to all ones. The count is",
            "  // loaded with every op that enters stage c, and the held lists, the",
            "  // queues, the free path and the link write take it only with an op",
            "  // strobe, which needs c_valid_q, so the copies agree on it whenever it is read.",
            "  always @(*) begin",
            "    assert (!u_orig.c_valid_q || u_orig.c_cells_q == u_mut.c_cells_q);",
            "  end",
        ],
    },
    "M51": {
        "top": "aw_ram_1rw",
        "sources": ["rtl/common/aw_ram_1rw.v"],
        "params": [("DEPTH", 128), ("WIDTH", 40)],
        "defines": ["SYNTHESIS"],
        "ram": {
            "module": "fakeram7_128x64",
            "source": "rtl/models/fakeram7_128x64.v",
            "read": ("ce_in", "addr_in", "rd_out"),
            "write": ("we_in", "addr_in", "wd_in"),
            "data_bits": 40,
        },
        "reset_differs": [],
        "unequal": [],
        "helpers": [
            "  // the mutant writes ones instead of zeros into the pad bits of the macro",
            "  // word above WIDTH. At 128 entries of 40 bits the wrapper uses one",
            "  // 128x64 macro and takes its read data from the low 40 bits of the",
            "  // macro output alone, so the copies need to agree only on those bits.",
        ],
    },
}


def ram_standin(row):
    """The ram wrapper's own header with an empty body."""
    text = open(os.path.join(ROOT, row["ram"]["source"])).read()
    match = re.search(r"^module\s+%s\b.*?^\);" % row["ram"]["module"], text, re.S | re.M)
    if not match:
        sys.exit("gen_miter: no header of %s" % row["ram"]["module"])
    return match.group(0) + "\nendmodule\n"


def elaborate(row, work):
    """Flattened netlist of the module as parsed JSON, rams as empty boxes."""
    files = [os.path.join(ROOT, f) for f in row["sources"]]
    if row["ram"]:
        stub = os.path.join(work, "ram_standin.v")
        open(stub, "w").write(ram_standin(row))
        files.append(stub)
    params = " ".join("-G %s=%d" % p for p in row["params"])
    params += "".join(" -D %s" % d for d in row.get("defines", []))
    netlist = os.path.join(work, "netlist.json")
    script = (
        "read_slang -I %s %s %s --top %s --empty-blackboxes; "
        "proc; flatten; memory_collect; opt_clean; write_json %s"
        % (os.path.join(ROOT, "rtl", "include"), params, " ".join(files), row["top"], netlist)
    )
    result = subprocess.run(["yosys", "-q", "-p", script], capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit("gen_miter: yosys failed\n" + result.stdout + result.stderr)
    return json.load(open(netlist))["modules"][row["top"]]


def registers(module):
    """Public names that together cover every flop bit, one name per flop."""
    flops = [
        tuple(cell["connections"]["Q"])
        for cell in module["cells"].values()
        if cell["type"] in FLOP_TYPES
    ]
    flop_bits = set(b for q in flops for b in q if isinstance(b, int))
    ports = set(module["ports"])
    names = {}
    for name, net in module["netnames"].items():
        bits = [b for b in net["bits"] if isinstance(b, int)]
        if not net["hide_name"] and bits and all(b in flop_bits for b in bits):
            names[name] = tuple(net["bits"])

    # an internal name ahead of a port that only copies it, and a name with a
    # stage suffix ahead of a wire that copies it
    def rank(name):
        staged = re.search(r"_(q|s[0-9]+|e[0-9]+)$", name) is not None
        return (name in ports, not staged, name.count("."), name)

    chosen = set()
    for q in flops:
        exact = [n for n, bits in names.items() if bits == q]
        if exact:
            chosen.add(min(exact, key=rank))
    covered = set(b for n in chosen for b in names[n] if isinstance(b, int))

    # flops without a name of their own are covered by the names that hold their bits
    while covered != flop_bits:
        gain = {n: len(set(bits) & (flop_bits - covered)) for n, bits in names.items()}
        best = min(gain, key=lambda n: (-gain[n], rank(n)))
        if gain[best] == 0:
            sys.exit("gen_miter: %d flop bits have no public name" % len(flop_bits - covered))
        chosen.add(best)
        covered.update(b for b in names[best] if isinstance(b, int))
    return sorted(chosen)


def memories(module):
    result = []
    for cell in module["cells"].values():
        if cell["type"] == "$mem_v2":
            result.append((cell["parameters"]["MEMID"].lstrip("\\"), int(cell["parameters"]["SIZE"], 2)))
    return sorted(result)


def ram_instances(module, row):
    if not row["ram"]:
        return []
    return sorted(n for n, c in module["cells"].items() if c["type"] == row["ram"]["module"])


def width(bits):
    return "[%d:0] " % (len(bits) - 1) if len(bits) > 1 else ""


def miter(row_id, row, module):
    ports = [(n, p["direction"], p["bits"]) for n, p in module["ports"].items()]
    inputs = [(n, b) for n, d, b in ports if d == "input"]
    outputs = [(n, b) for n, d, b in ports if d == "output"]
    if "clk" not in dict(inputs):
        sys.exit("gen_miter: %s has no clk" % row["top"])
    has_reset = "rst_n" in dict(inputs)
    regs = registers(module)
    mems = memories(module)
    rams = ram_instances(module, row)
    for name in row["unequal"] + row["reset_differs"]:
        if name not in regs:
            sys.exit("gen_miter: %s is no register of %s" % (name, row["top"]))

    lines = []
    w = lines.append
    w("// generated from the RTL by dv/mutants/proofs/gen_miter.py with"
      " 'python3 gen_miter.py %s' in that folder, do not edit" % row_id)
    w("module %s_miter (" % row_id)
    for i, (name, _) in enumerate(inputs):
        w("    input wire %s%s%s" % (width(_), name, "," if i + 1 < len(inputs) else ""))
    w(");")
    w("")

    w("  // outputs of both copies")
    for name, bits in outputs:
        w("  wire %s%s_orig;" % (width(bits), name))
        w("  wire %s%s_mut;" % (width(bits), name))
    w("")

    for instance, suffix, module_name in (
        ("u_orig", "orig", row["top"]),
        ("u_mut", "mut", "%s_%s" % (row["top"], row_id.lower())),
    ):
        w("  %s #(" % module_name)
        for i, (name, value) in enumerate(row["params"]):
            w("      .%s(%d)%s" % (name, value, "," if i + 1 < len(row["params"]) else ""))
        w("  ) %s (" % instance)
        connections = [(n, n) for n, _ in inputs] + [(n, "%s_%s" % (n, suffix)) for n, _ in outputs]
        for i, (port, signal) in enumerate(connections):
            w("      .%s(%s)%s" % (port, signal, "," if i + 1 < len(connections) else ""))
        w("  );")
        w("")

    if has_reset:
        w("  // reset in the first cycle, and the same power-up state in both copies")
    else:
        w("  // the same power-up state in both copies")
    if row["reset_differs"]:
        w("  // apart from %s, which shows its own reset value there" % ", ".join(row["reset_differs"]))
    w("  reg first_q = 1'b1;")
    if mems:
        w("  integer i;")
    w("")
    w("  always @(posedge clk) begin")
    w("    first_q <= 1'b0;")
    w("  end")
    w("")
    w("  always @(*) begin")
    w("    if (first_q) begin")
    if has_reset:
        w("      assume (!rst_n);")
    for name in regs:
        if name not in row["reset_differs"]:
            w("      assume (u_orig.%s == u_mut.%s);" % (name, name))
    for name, size in mems:
        w("      for (i = 0; i < %d; i = i + 1) begin" % size)
        w("        assume (u_orig.%s[i] == u_mut.%s[i]);" % (name, name))
        w("      end")
    w("    end")
    w("  end")
    w("")

    if rams:
        read_en, read_addr, read_data = row["ram"]["read"]
        write_en, write_addr, write_data = row["ram"]["write"]
        # with data_bits the copies agree on those low bits of every word; a
        # ram bit depends only on the writes to that bit, so it is enough that
        # the writes agree on them
        data_bits = row["ram"].get("data_bits")
        part = "[%d:0]" % (data_bits - 1) if data_bits else ""
        w("  // ram read data is free and the same in both copies, which is sound")
        w("  // because the helpers below prove that both copies issue the same requests")
        w("  always @(*) begin")
        for ram in rams:
            w("    assume (u_orig.%s.%s%s == u_mut.%s.%s%s);" % (ram, read_data, part, ram, read_data, part))
        w("  end")
        w("")

    w("  // every output after the first cycle")
    w("  always @(*) begin")
    w("    if (!first_q) begin")
    for name, _ in outputs:
        w("      assert (%s_orig == %s_mut);" % (name, name))
    w("    end")
    w("  end")
    w("")

    w("  // induction helpers: equal state apart from %s" % (", ".join(row["unequal"]) or "nothing"))
    w("  always @(*) begin")
    for name in regs:
        if name not in row["unequal"]:
            w("    assert (u_orig.%s == u_mut.%s);" % (name, name))
    for name, size in mems:
        w("    for (i = 0; i < %d; i = i + 1) begin" % size)
        w("      assert (u_orig.%s[i] == u_mut.%s[i]);" % (name, name))
        w("    end")
    for ram in rams:
        w("    assert (u_orig.%s.%s == u_mut.%s.%s);" % (ram, read_en, ram, read_en))
        w("    assert (!u_orig.%s.%s || u_orig.%s.%s == u_mut.%s.%s);"
          % (ram, read_en, ram, read_addr, ram, read_addr))
        w("    assert (u_orig.%s.%s == u_mut.%s.%s);" % (ram, write_en, ram, write_en))
        w("    assert (!u_orig.%s.%s || u_orig.%s.%s == u_mut.%s.%s);"
          % (ram, write_en, ram, write_addr, ram, write_addr))
        w("    assert (!u_orig.%s.%s || u_orig.%s.%s%s == u_mut.%s.%s%s);"
          % (ram, write_en, ram, write_data, part, ram, write_data, part))
    w("  end")
    w("")
    lines.extend(row["helpers"])
    w("")
    w("endmodule")

    if row["ram"]:
        w("")
        w("// the ram wrapper without contents, whose read data the solver leaves free")
        lines.extend(ram_standin(row).rstrip("\n").split("\n"))
    return "\n".join(lines) + "\n"


def main():
    ids = sys.argv[1:]
    if not ids or any(i not in ROWS for i in ids):
        sys.exit("usage: gen_miter.py ID...   (rows: %s)" % " ".join(sorted(ROWS)))
    for row_id in ids:
        row = ROWS[row_id]
        with tempfile.TemporaryDirectory() as work:
            module = elaborate(row, work)
        path = os.path.join(HERE, "%s_miter.sv" % row_id)
        open(path, "w").write(miter(row_id, row, module))
        print("gen_miter: wrote %s_miter.sv" % row_id)


if __name__ == "__main__":
    main()
