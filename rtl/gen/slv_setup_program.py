#!/usr/bin/env python3
# =============================================================================
# slv_setup_program.py : schedules the slice setup programs
# =============================================================================

import argparse
import heapq
import pathlib
import re

RTL = pathlib.Path(__file__).resolve().parent.parent

LAYER_RANGE = range(4, 17)
EYES = 2

# -----------------------------------------------------------------------------
# Instruction fields, most significant first, as in slv_setup_instr_t
# -----------------------------------------------------------------------------
REG_W = 9
FIELDS = [
    ("valid", 1),
    ("last", 1),
    ("layer", 4),
    ("eye", 1),
    ("a_cfg", 1),
    ("a_neg", 1),
    ("a_index", REG_W),
    ("b_const", 1),
    ("b_alt", 1),
    ("b_index", REG_W),
    ("c_kind", 2),
    ("c_neg", 1),
    ("c_index", REG_W),
    ("reg_write", 1),
    ("reg_index", REG_W),
    ("table_write", 1),
    ("table_word", 5),
    ("eye_done", 1),
]
INSTR_W = sum(width for _, width in FIELDS)

# Configuration operands (a_cfg), as SETUP_CFG_* in the package
CFG = {
    "QX": 0, "QY": 1, "QZ": 2, "QW": 3,
    "PX": 4, "PY": 5, "PZ": 6,
    "SIZE_A": 7, "SIZE_B": 8, "ASPECT_OR_ONE": 9, "W0_OR_ONE": 10,
    "W0_IF_QUAD": 11, "H0": 12, "SEED_A": 13, "SEED_B": 14,
    "EYE_QX": 16, "EYE_QY": 17, "EYE_QZ": 18, "EYE_QW": 19,
    "EYE_PX": 20, "EYE_PY": 21, "EYE_PZ": 22,
    "HEAD_QX": 24, "HEAD_QY": 25, "HEAD_QZ": 26, "HEAD_QW": 27,
}

# Constant operands (b_const, c_kind CONST), as SETUP_CONST_*
CONST = {"ZERO": 0, "ONE": 1, "TWO": 2, "HALF": 3, "CYL": 4, "QUAD": 5}

C_REG, C_CONST, C_POSE = 0, 1, 2

# Fixed registers: per-eye world-from-eye at 32 e, eye-from-head copy 16 above
ALT_BIT = 16
X_BASE = [0, 32]
E_BASE = [X_BASE[0] + ALT_BIT, X_BASE[1] + ALT_BIT]
LAYER_BASE = 64
LAYER_WORDS = 17
TABLE_WORDS = 24
SEED_INDEX_W = 6
SEED_FRACTION_W = 10


# Register file depth of slv_setup: fixed block, 17 words a layer, 32 temporaries
def register_depth(layers):
    need = LAYER_BASE + 32 + LAYER_WORDS * layers
    return 1 << (need - 1).bit_length()


def package_int(name):
    text = (RTL / "slv_pkg.sv").read_text()
    match = re.search(rf"localparam\s+int\s+unsigned\s+{name}\s*=\s*(\d+)\s*;", text)
    if not match:
        raise SystemExit(f"{name} not found in slv_pkg.sv")
    return int(match.group(1))


# -----------------------------------------------------------------------------
# Operations
# -----------------------------------------------------------------------------
class Op:
    def __init__(self, dest, a, b, c, layer=0, eye=0, group=0, word=None):
        self.dest = dest
        self.a = a
        self.b = b
        self.c = c
        self.layer = layer
        self.eye = eye
        self.group = group
        self.word = word
        self.preds = []
        self.succs = []
        self.height = 0
        self.issue = None
        self.reg = None
        self.eye_done = False
        self.last = False


def reg(name, neg=False, alt=False):
    return ("reg", name, neg, alt)


def cfg(code, neg=False):
    return ("cfg", CFG[code], neg, False)


def const(code):
    return ("const", CONST[code], False, False)


def pose(index):
    return ("pose", index, False, False)


class Program:
    def __init__(self):
        self.ops = []

    def fma(self, dest, a, b, c, **kw):
        op = Op(dest, a, b, c, **kw)
        self.ops.append(op)
        return op

    # Rotation matrix of a unit quaternion, written to names[r][c]
    def rotation(self, quat, names, **kw):
        qx, qy, qz, qw = quat
        tag = names[0][0][:-6]
        x2, y2, z2 = f"{tag}.x2", f"{tag}.y2", f"{tag}.z2"
        self.fma(x2, qx, const("TWO"), const("ZERO"), **kw)
        self.fma(y2, qy, const("TWO"), const("ZERO"), **kw)
        self.fma(z2, qz, const("TWO"), const("ZERO"), **kw)
        wx2, wy2, wz2 = f"{tag}.wx2", f"{tag}.wy2", f"{tag}.wz2"
        self.fma(wx2, qw, reg(x2), const("ZERO"), **kw)
        self.fma(wy2, qw, reg(y2), const("ZERO"), **kw)
        self.fma(wz2, qw, reg(z2), const("ZERO"), **kw)
        diagonal = [(0, qy, y2, qz, z2), (1, qx, x2, qz, z2), (2, qx, x2, qy, y2)]
        for index, first, first2, second, second2 in diagonal:
            partial = f"{tag}.d{index}"
            self.fma(partial, neg(first), reg(first2), const("ONE"), **kw)
            self.fma(names[index][index], neg(second), reg(second2), reg(partial), **kw)
        self.fma(names[0][1], qx, reg(y2), reg(wz2, neg=True), **kw)
        self.fma(names[1][0], qx, reg(y2), reg(wz2), **kw)
        self.fma(names[0][2], qx, reg(z2), reg(wy2), **kw)
        self.fma(names[2][0], qx, reg(z2), reg(wy2, neg=True), **kw)
        self.fma(names[1][2], qy, reg(z2), reg(wx2, neg=True), **kw)
        self.fma(names[2][1], qy, reg(z2), reg(wx2), **kw)


def neg(operand):
    kind, value, negate, alt = operand
    return (kind, value, not negate, alt)


def layer_names(layer):
    base = f"L{layer}"
    rotation = [[f"{base}.R{r}{c}.final" for c in range(3)] for r in range(3)]
    inverse_t = [f"{base}.Gt{r}" for r in range(3)]
    scale = [f"{base}.s{r}" for r in range(3)]
    offset = [f"{base}.t{r}" for r in range(2)]
    return rotation, inverse_t, scale, offset


def eye_names(eye, prefix):
    rotation = [[f"{prefix}{eye}.R{r}{c}.final" for c in range(3)] for r in range(3)]
    translation = [f"{prefix}{eye}.t{r}" for r in range(3)]
    return rotation, translation


def fixed_registers(layers):
    fixed = {}
    for eye in range(EYES):
        for prefix, base in (("X", X_BASE[eye]), ("E", E_BASE[eye])):
            rotation, translation = eye_names(eye, prefix)
            for r in range(3):
                for c in range(3):
                    fixed[rotation[r][c]] = base + 3 * r + c
                fixed[translation[r]] = base + 9 + r
    for layer in range(layers):
        rotation, inverse_t, scale, offset = layer_names(layer)
        base = LAYER_BASE + LAYER_WORDS * layer
        for r in range(3):
            for c in range(3):
                fixed[rotation[r][c]] = base + 3 * r + c
            fixed[inverse_t[r]] = base + 9 + r
            fixed[scale[r]] = base + 12 + r
        for r in range(2):
            fixed[offset[r]] = base + 15 + r
    return fixed


# -----------------------------------------------------------------------------
# Per-frame program: eye poses, layer rotations, inverses and texture scales
# -----------------------------------------------------------------------------
def frame_program(layers):
    program = Program()
    for eye in range(EYES):
        rotation, translation = eye_names(eye, "E")
        quat = [cfg("EYE_QX"), cfg("EYE_QY"), cfg("EYE_QZ"), cfg("EYE_QW")]
        program.rotation(quat, rotation, eye=eye, group=0)
        for r, code in enumerate(("EYE_PX", "EYE_PY", "EYE_PZ")):
            program.fma(translation[r], cfg(code), const("ONE"), const("ZERO"), eye=eye, group=0)

    for layer in range(layers):
        kw = {"layer": layer, "group": 1 + layer}
        rotation, inverse_t, scale, offset = layer_names(layer)
        quat = [cfg("QX"), cfg("QY"), cfg("QZ"), cfg("QW")]
        program.rotation(quat, rotation, **kw)

        # Translation of the inverse pose
        for i in range(3):
            acc = f"L{layer}.gt{i}"
            program.fma(acc + "a", cfg("PX", True), reg(rotation[0][i]), const("ZERO"), **kw)
            program.fma(acc + "b", cfg("PY", True), reg(rotation[1][i]), reg(acc + "a"), **kw)
            program.fma(inverse_t[i], cfg("PZ", True), reg(rotation[2][i]), reg(acc + "b"), **kw)

        # Reciprocals of both sizes: seed and two Newton steps
        recips = []
        for size, seed in (("SIZE_A", "SEED_A"), ("SIZE_B", "SEED_B")):
            tag = f"L{layer}.{size}"
            program.fma(tag + ".y0", cfg(seed), const("ONE"), const("ZERO"), **kw)
            program.fma(tag + ".e0", cfg(size, True), reg(tag + ".y0"), const("ONE"), **kw)
            program.fma(tag + ".y1", reg(tag + ".y0"), reg(tag + ".e0"), reg(tag + ".y0"), **kw)
            program.fma(tag + ".e1", cfg(size, True), reg(tag + ".y1"), const("ONE"), **kw)
            program.fma(tag + ".r", reg(tag + ".y1"), reg(tag + ".e1"), reg(tag + ".y1"), **kw)
            recips.append(tag + ".r")
        recip_a, recip_b = recips

        # Texture scale and offset
        program.fma(scale[2], reg(recip_a), const("CYL"), const("QUAD"), **kw)
        program.fma(f"L{layer}.rE", reg(recip_b), reg(scale[2]), const("ZERO"), **kw)
        program.fma(f"L{layer}.q", cfg("ASPECT_OR_ONE"), reg(f"L{layer}.rE"), const("ZERO"), **kw)
        program.fma(scale[1], cfg("H0", True), reg(f"L{layer}.q"), const("ZERO"), **kw)
        program.fma(scale[0], cfg("W0_OR_ONE"), reg(recip_a), const("ZERO"), **kw)
        program.fma(offset[0], cfg("W0_IF_QUAD"), const("HALF"), const("ZERO"), **kw)
        program.fma(offset[1], cfg("H0"), const("HALF"), const("ZERO"), **kw)
    return program


# -----------------------------------------------------------------------------
# Per-slice program: head pose, eye poses in world, layer-from-eye transforms
# -----------------------------------------------------------------------------
def slice_program(layers):
    program = Program()
    head = [[f"H.R{r}{c}.final" for c in range(3)] for r in range(3)]
    quat = [cfg("HEAD_QX"), cfg("HEAD_QY"), cfg("HEAD_QZ"), cfg("HEAD_QW")]
    program.rotation(quat, head, group=0)

    for eye in range(EYES):
        group = 1 if eye == 0 else 2 + layers
        x_rotation, x_translation = eye_names(eye, "X")
        e_rotation, _ = eye_names(eye, "E")
        for i in range(3):
            for j in range(3):
                tag = f"X{eye}.acc{i}{j}"
                program.fma(tag + "a", reg(head[i][0]), reg(e_rotation[0][j]), const("ZERO"),
                            eye=eye, group=group)
                program.fma(tag + "b", reg(head[i][1]), reg(e_rotation[1][j]), reg(tag + "a"),
                            eye=eye, group=group)
                program.fma(x_rotation[i][j], reg(head[i][2]), reg(e_rotation[2][j]),
                            reg(tag + "b"), eye=eye, group=group)
            tag = f"X{eye}.acct{i}"
            program.fma(tag + "a", cfg("EYE_PX"), reg(head[i][0]), pose(i), eye=eye, group=group)
            program.fma(tag + "b", cfg("EYE_PY"), reg(head[i][1]), reg(tag + "a"),
                        eye=eye, group=group)
            program.fma(x_translation[i], cfg("EYE_PZ"), reg(head[i][2]), reg(tag + "b"),
                        eye=eye, group=group)

        for layer in range(layers):
            group = (2 if eye == 0 else 3 + layers) + layer
            kw = {"layer": layer, "eye": eye, "group": group}
            rotation, inverse_t, scale, offset = layer_names(layer)
            tag = f"N{eye}.{layer}"
            unscaled = [[f"{tag}.R{i}{j}" for j in range(3)] for i in range(3)]
            eye_t = [f"{tag}.t{i}" for i in range(3)]

            # Unscaled layer-from-eye, rotation written transposed as the bound
            for i in range(3):
                for j in range(3):
                    acc = f"{tag}.acc{i}{j}"
                    program.fma(acc + "a", reg(rotation[0][i]), reg(x_rotation[0][j], alt=True),
                                const("ZERO"), **kw)
                    program.fma(acc + "b", reg(rotation[1][i]), reg(x_rotation[1][j], alt=True),
                                reg(acc + "a"), **kw)
                    program.fma(unscaled[i][j], reg(rotation[2][i]),
                                reg(x_rotation[2][j], alt=True), reg(acc + "b"),
                                word=12 + 4 * j + i, **kw)
            for i in range(3):
                acc = f"{tag}.acct{i}"
                program.fma(acc + "a", reg(rotation[0][i]), reg(x_translation[0], alt=True),
                            reg(inverse_t[i]), **kw)
                program.fma(acc + "b", reg(rotation[1][i]), reg(x_translation[1], alt=True),
                            reg(acc + "a"), **kw)
                program.fma(eye_t[i], reg(rotation[2][i]), reg(x_translation[2], alt=True),
                            reg(acc + "b"), word=12 + 4 * i + 3, **kw)

            # Scaled transform for the lanes
            for i in range(3):
                for j in range(3):
                    program.fma(None, reg(scale[i]), reg(unscaled[i][j]), const("ZERO"),
                                word=4 * i + j, **kw)
                addend = reg(offset[i]) if i < 2 else const("ZERO")
                program.fma(None, reg(scale[i]), reg(eye_t[i]), addend, word=4 * i + 3, **kw)
    return program


# -----------------------------------------------------------------------------
# List scheduling and register allocation
# -----------------------------------------------------------------------------
def schedule(program, latency, fixed, temp_base, reg_limit, origin_latency):
    producer = {}
    for op in program.ops:
        if op.dest is not None:
            if op.dest in producer:
                raise SystemExit(f"{op.dest} written twice")
            producer[op.dest] = op
    for op in program.ops:
        for kind, value, _, _ in (op.a, op.b, op.c):
            if kind == "reg" and value in producer:
                pred = producer[value]
                op.preds.append(pred)
                pred.succs.append(op)
            elif kind == "reg" and value not in fixed:
                raise SystemExit(f"{value} read but never written")

    # Height: longest latency path to any sink
    for op in reversed(program.ops):
        op.height = latency + max((succ.height for succ in op.succs), default=0)

    waiting = {id(op): len(op.preds) for op in program.ops}
    earliest = {id(op): 0 for op in program.ops}
    ready = []
    for index, op in enumerate(program.ops):
        op.index = index
        if not op.preds:
            heapq.heappush(ready, (op.group, -op.height, index, op))
    timed = []
    cycle = 0
    slots = []
    issued = 0
    while issued < len(program.ops):
        while timed and timed[0][0] <= cycle:
            _, _, op = heapq.heappop(timed)
            heapq.heappush(ready, (op.group, -op.height, op.index, op))
        if ready:
            _, _, _, op = heapq.heappop(ready)
            op.issue = cycle
            slots.append(op)
            issued += 1
            for succ in op.succs:
                waiting[id(succ)] -= 1
                earliest[id(succ)] = max(earliest[id(succ)], cycle + latency)
                if waiting[id(succ)] == 0:
                    heapq.heappush(timed, (earliest[id(succ)], succ.index, succ))
        else:
            slots.append(None)
        cycle += 1

    # Registers: a value occupies its register from its write to its last read
    write_delay = latency - 1
    values = [op for op in program.ops if op.dest is not None and op.dest not in fixed]
    values.sort(key=lambda op: op.issue)
    free = []
    next_reg = temp_base
    busy = []
    for op in values:
        if not op.succs:
            raise SystemExit(f"{op.dest} is never read")
        start = op.issue + write_delay
        while busy and busy[0][0] < start:
            _, register = heapq.heappop(busy)
            heapq.heappush(free, register)
        if free:
            op.reg = heapq.heappop(free)
        else:
            op.reg = next_reg
            next_reg += 1
        last_read = max(succ.issue for succ in op.succs)
        heapq.heappush(busy, (last_read, op.reg))
    for op in program.ops:
        if op.dest is not None and op.dest in fixed:
            op.reg = fixed[op.dest]
    if next_reg > reg_limit:
        raise SystemExit(f"program needs {next_reg} registers, limit {reg_limit}")

    # The table gathers an entry's words and writes it whole with its last word
    for eye in range(EYES):
        writes = [op for op in slots if op is not None and op.word is not None and op.eye == eye]
        for start in range(0, len(writes), TABLE_WORDS):
            entry = writes[start:start + TABLE_WORDS]
            if len({op.layer for op in entry}) != 1 or len({op.word for op in entry}) != TABLE_WORDS:
                raise SystemExit("table entries of one eye are not written one at a time")

    # The table forms each entry's origin after its last word, which takes
    # TABLE_ORIGIN_LATENCY cycles before the next entry of that eye may end.
    for eye in range(EYES):
        ends = [op.issue for op in slots if op is not None and op.word is not None and op.eye == eye]
        ends = ends[TABLE_WORDS - 1::TABLE_WORDS]
        for first, second in zip(ends, ends[1:]):
            if second - first < origin_latency:
                raise SystemExit(f"entries of eye {eye} end {second - first} cycles apart, "
                                 f"the table needs {origin_latency}")

    # Markers: the last table write of each eye, the last operation
    for eye in range(EYES):
        writes = [op for op in slots if op is not None and op.word is not None and op.eye == eye]
        if writes:
            writes[-1].eye_done = True
    slots[-1].last = True
    return slots, next_reg


def register_of(name, producer_regs, fixed):
    if name in fixed:
        return fixed[name]
    return producer_regs[name]


def encode(op, producer_regs, fixed):
    fields = dict.fromkeys((name for name, _ in FIELDS), 0)
    if op is None:
        return 0
    fields["valid"] = 1
    fields["last"] = int(op.last)
    fields["layer"] = op.layer
    fields["eye"] = op.eye

    kind, value, negate, _ = op.a
    fields["a_neg"] = int(negate)
    if kind == "cfg":
        fields["a_cfg"] = 1
        fields["a_index"] = value
    else:
        fields["a_index"] = register_of(value, producer_regs, fixed)

    kind, value, negate, alt = op.b
    assert not negate
    fields["b_alt"] = int(alt)
    if kind == "const":
        fields["b_const"] = 1
        fields["b_index"] = value
    else:
        fields["b_index"] = register_of(value, producer_regs, fixed)

    kind, value, negate, _ = op.c
    fields["c_neg"] = int(negate)
    if kind == "const":
        fields["c_kind"] = C_CONST
        fields["c_index"] = value
    elif kind == "pose":
        fields["c_kind"] = C_POSE
        fields["c_index"] = value
    else:
        fields["c_kind"] = C_REG
        fields["c_index"] = register_of(value, producer_regs, fixed)

    if op.dest is not None:
        fields["reg_write"] = 1
        fields["reg_index"] = op.reg
    if op.word is not None:
        fields["table_write"] = 1
        fields["table_word"] = op.word
    fields["eye_done"] = int(op.eye_done)

    word = 0
    for name, width in FIELDS:
        assert fields[name] < (1 << width), name
        word = (word << width) | fields[name]
    return word


def build(layers, latency, reg_limit, origin_latency):
    fixed = fixed_registers(layers)
    temp_base = LAYER_BASE + LAYER_WORDS * layers
    results = {}
    for name, maker in (("frame", frame_program), ("slice", slice_program)):
        program = maker(layers)
        slots, used = schedule(program, latency, fixed, temp_base, reg_limit, origin_latency)
        producer_regs = {op.dest: op.reg for op in program.ops if op.dest is not None}
        words = [encode(op, producer_regs, fixed) for op in slots]
        results[name] = (words, len(program.ops), used)
    return results


# -----------------------------------------------------------------------------
# Output
# -----------------------------------------------------------------------------
def seed_table():
    rows = []
    for index in range(1 << SEED_INDEX_W):
        middle = 1.0 + (index + 0.5) / (1 << SEED_INDEX_W)
        value = 2.0 / middle
        fraction = int(round((value - 1.0) * (1 << SEED_FRACTION_W)))
        fraction = min(fraction, (1 << SEED_FRACTION_W) - 1)
        rows.append(f"      {SEED_INDEX_W}'d{index}: seed_fraction = "
                    f"{SEED_FRACTION_W}'d{fraction};")
    return rows


def write_program(results_by_layers, fma_latency, path):
    hex_w = (INSTR_W + 3) // 4
    blocks = []
    for layers, results in results_by_layers.items():
        cases = []
        for name in ("frame", "slice"):
            words = results[name][0]
            rows = [f"          {name.upper()}_PC_W'({pc}): {name}_word = "
                    f"{INSTR_W}'h{word:0{hex_w}x};" for pc, word in enumerate(words)]
            cases.append(f"""      always_comb begin
        case (setup_program_pc)
{chr(10).join(rows)}
          default: {name}_word = '0;
        endcase
      end""")
        blocks.append(f"""    {layers}: begin : g_layers_{layers}
      logic [SETUP_INSTR_W-1:0] frame_word;
      logic [SETUP_INSTR_W-1:0] slice_word;

{cases[0].replace("FRAME_PC_W", "SETUP_PC_W")}

{cases[1].replace("SLICE_PC_W", "SETUP_PC_W")}

      assign program_setup_instr = setup_program_slice ? slice_word : frame_word;
    end""")

    text = f"""// =============================================================================
// slv_setup_program.sv : setup program table, written by gen/slv_setup_program.py
// =============================================================================

module slv_setup_program
  import slv_pkg::*;
#(
    parameter int unsigned MAX_LAYERS = 16
) (
    input  logic                              setup_program_slice,
    input  logic             [SETUP_PC_W-1:0] setup_program_pc,
    output slv_setup_instr_t                  program_setup_instr
);

  // The schedule holds only for the multiply-add latency it was made for
  localparam int unsigned SCHEDULED_FMA_LATENCY = {fma_latency};

  if (FP_FMA_LATENCY != SCHEDULED_FMA_LATENCY) begin : g_stale
    $error("slv_setup_program: scheduled for another multiply-add latency");
  end

  if (SETUP_INSTR_W != {INSTR_W}) begin : g_format
    $error("slv_setup_program: instruction format differs from the package");
  end

  case (MAX_LAYERS)
{chr(10).join(blocks)}
    default:
    begin : g_unsupported
      $error("slv_setup_program: no program for MAX_LAYERS %0d", MAX_LAYERS);
    end
  endcase

endmodule
"""
    path.write_text(text)


def write_seed(path):
    text = f"""// =============================================================================
// slv_setup_seed.sv : reciprocal seed table, written by gen/slv_setup_program.py
// =============================================================================

module slv_setup_seed
  import slv_pkg::*;
(
    input  logic [SETUP_SEED_INDEX_W-1:0]    seed_index,
    output logic [SETUP_SEED_FRACTION_W-1:0] seed_fraction
);

  always_comb begin
    case (seed_index)
{chr(10).join(seed_table())}
      default: seed_fraction = '0;
    endcase
  end

endmodule
"""
    path.write_text(text)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--report", action="store_true", help="print program lengths only")
    args = parser.parse_args()

    fma_latency = package_int("FP_FMA_LATENCY")
    stages = package_int("SETUP_OPERAND_STAGES")
    latency = stages + fma_latency + 1
    origin_latency = package_int("TABLE_ORIGIN_LATENCY")

    results_by_layers = {}
    for layers in LAYER_RANGE:
        results = build(layers, latency, register_depth(layers), origin_latency)
        results_by_layers[layers] = results
        frame_words, frame_ops, frame_regs = results["frame"]
        slice_words, slice_ops, slice_regs = results["slice"]
        print(f"MAX_LAYERS {layers:2d}: frame {len(frame_words):4d} cycles ({frame_ops} ops), "
              f"slice {len(slice_words):4d} cycles ({slice_ops} ops), "
              f"registers {max(frame_regs, slice_regs)}")
    if args.report:
        return
    write_program(results_by_layers, fma_latency, RTL / "slv_setup_program.sv")
    write_seed(RTL / "slv_setup_seed.sv")


if __name__ == "__main__":
    main()
