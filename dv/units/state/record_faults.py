#!/usr/bin/env python3
"""Planted record faults of the state discriminator, run against a test row on a copy of the tree.

  record_faults.py list
  record_faults.py run FAULT ROW [--tests REGEX]

Each fault is planted on a copy of the tree under build/faults/FAULT/. There
pxt_state becomes pxt_state_core, with its checker and cover binds, and a
wrapper named pxt_state passes every port through except the record output,
which it corrupts in the motion section. The core's own checker therefore
still sees correct words, and only the testbench can catch the fault. The
wrapper finds the motion section from the core's word count and the ion
count in header word 0. The product's files are never changed.
"""

import os
import re
import sys

from level_faults import copy_tree, edit, parse_command, run_row

UNIT = "rtl/state/pxt_state.sv"
BINDS = ["dv/checkers/binds/pxt_state_binds.sv", "dv/checkers/binds/pxt_state_cov_binds.sv"]
FILES = "dv/units/state/test_state_unit.f"
WRAPPER = "dv/units/state/pxt_state_fault.sv"
RECORD_PORTS = {"state_result_rec_valid": "core_rec_valid",
                "state_result_rec_ready": "core_rec_ready",
                "state_result_rec": "core_rec"}

# name: (number in the wrapper, description)
FAULTS = {
    "control": (0, "none, the wrapper alone, which every row must pass"),
    "motion_dropped": (1, "the first motion word of every record is dropped"),
    "motion_swapped": (2, "the first two motion words of every record change places"),
    "motion_alarm_flipped": (3, "the alarm bit of the last motion word of every record is inverted"),
    "motion_state_bits": (4, "the state bits are cleared in every other motion word, as if the "
                             "entries ran on into the motion section"),
}

BODY = """
  localparam int unsigned Fault = {fault};
  localparam int unsigned WordW = 9;
  localparam int unsigned AlarmBit = 61;
  localparam logic [AxiDataW-1:0] StateBits = {{10'd0, 4'hF, 18'd0, 14'h3FFF, 18'd0}};

  typedef enum logic [1:0] {{
    SwapIdle,
    SwapSecond,
    SwapFirst
  }} swap_e;

  logic             core_rec_valid;
  logic             core_rec_ready;
  pxt_rec_word_t    core_rec;
  logic             core_fire;
  logic             out_fire;
  logic [WordW-1:0] word_q;
  logic [      7:0] ions_q;
  logic [WordW-1:0] motion_start;
  logic [WordW-1:0] motion_end;
  logic             in_motion;
  logic             first_motion;
  logic             last_motion;
  swap_e            swap_q;
  pxt_rec_word_t    hold_q;

  pxt_state_core u_core (
{connections}
  );

  // Count the core's words and take the ion count from header word 0
  assign core_fire = core_rec_valid && core_rec_ready;
  assign out_fire  = state_result_rec_valid && state_result_rec_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q <= '0;
      ions_q <= '0;
    end else if (core_fire) begin
      word_q <= core_rec.last ? '0 : word_q + 1'b1;
      if (word_q == '0) begin
        ions_q <= core_rec.data[39:32];
      end
    end
  end

  // Find the motion section, N words before the two rotation words
  assign motion_start = WordW'(4) + {{ions_q, 1'b0}};
  assign motion_end   = motion_start + WordW'(ions_q);
  assign in_motion    = word_q >= motion_start && word_q < motion_end;
  assign first_motion = word_q == motion_start;
  assign last_motion  = ions_q != '0 && word_q == motion_end - 1'b1;

  // Hold the first motion word while the second one leaves in its place
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_q <= SwapIdle;
      hold_q <= '0;
    end else begin
      case (swap_q)
        SwapIdle: begin
          if (Fault == 2 && first_motion && core_fire) begin
            swap_q <= SwapSecond;
            hold_q <= core_rec;
          end
        end
        SwapSecond: begin
          if (out_fire) begin
            swap_q <= SwapFirst;
          end
        end
        default: begin
          if (core_fire) begin
            swap_q <= SwapIdle;
          end
        end
      endcase
    end
  end

  // Corrupt the record output
  always_comb begin
    state_result_rec_valid = core_rec_valid;
    state_result_rec       = core_rec;
    core_rec_ready         = state_result_rec_ready;
    if (Fault == 1 && first_motion) begin
      state_result_rec_valid = 1'b0;
      core_rec_ready         = 1'b1;
    end else if (Fault == 2 && swap_q == SwapIdle && first_motion) begin
      state_result_rec_valid = 1'b0;
      core_rec_ready         = 1'b1;
    end else if (Fault == 2 && swap_q == SwapSecond) begin
      state_result_rec.header = hold_q.header;
      state_result_rec.last   = hold_q.last;
      core_rec_ready          = 1'b0;
    end else if (Fault == 2 && swap_q == SwapFirst) begin
      state_result_rec.data = hold_q.data;
    end else if (Fault == 3 && last_motion) begin
      state_result_rec.data[AlarmBit] = !core_rec.data[AlarmBit];
    end else if (Fault == 4 && in_motion && !word_q[0]) begin
      state_result_rec.data = core_rec.data & ~StateBits;
    end
  end

endmodule
"""


def wrapper(header, fault):
    """The faulty pxt_state around the core, with the core's own port list."""
    names = []
    for line in header.splitlines():
        match = re.match(r"\s*(input|output)\b.*?(\w+)\s*,?\s*$", line)
        if match:
            names.append(match.group(2))
    if not names or any(port not in names for port in RECORD_PORTS):
        raise SystemExit(f"the port list of {UNIT} was not understood")
    width = max(len(name) for name in names)
    connections = ",\n".join(f"      .{name:<{width}} ({RECORD_PORTS.get(name, name)})"
                             for name in names)
    return ("// State discriminator with a planted record fault\n\n" + header + "\n" +
            BODY.format(fault=fault, connections=connections))


def make_copy(name):
    number, _ = FAULTS[name]
    copy = copy_tree(name)

    # Rename the unit and read its port list
    path = os.path.join(copy, UNIT)
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    found = re.search(r"^module pxt_state\n.*?^\);\n", text, re.S | re.M)
    if not found:
        raise SystemExit(f"{name}: no module header in {UNIT}")
    header = found.group(0)
    edit(copy, name, UNIT, [("module pxt_state\n", "module pxt_state_core\n")])

    # Keep the checker and cover points on the core
    for binds in BINDS:
        edit(copy, name, binds, [("bind pxt_state ", "bind pxt_state_core ")])

    # Add the wrapper behind the core
    with open(os.path.join(copy, WRAPPER), "w", encoding="utf-8") as handle:
        handle.write(wrapper(header, number))
    edit(copy, name, FILES, [(UNIT + "\n", UNIT + "\n" + WRAPPER + "\n")])
    return copy


def main(argv):
    args = parse_command(argv, __doc__, FAULTS)
    if args.command == "list":
        for name, (_, text) in FAULTS.items():
            print(f"{name}: {text}")
        return 0
    copy = make_copy(args.fault)
    return run_row(copy, args.fault, FAULTS[args.fault][1], args.row, args.tests)


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
