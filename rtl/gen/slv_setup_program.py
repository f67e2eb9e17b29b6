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
    ("table_both", 1),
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
    "EYE_PX": 20, "EYE_PY": 21, "EYE_PZ": 22,
    "HEAD_QX": 24, "HEAD_QY": 25, "HEAD_QZ": 26, "HEAD_QW": 27,
}

# Constant operands (b_const, c_kind CONST), as SETUP_CONST_*
CONST = {"ZERO": 0, "ONE": 1, "TWO": 2, "HALF": 3, "CYL": 4, "QUAD": 5}

C_REG, C_CONST, C_POSE = 0, 1, 2

# Fixed registers: head rotation and the eyes' world positions, and 16 above
# them the identity and the eyes' head positions read by head-locked layers
ALT_BIT = 16
HEAD_BASE = 0
EYE_T_BASE = [9, 12]
LAYER_BASE = 32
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
    def __init__(self, dest, a, b, c, layer=0, eye=0, group=0, word=None, both=False):
        self.dest = dest
        self.a = a
        self.b = b
        self.c = c
        self.layer = layer
        self.eye = eye
        self.group = group
        self.word = word
        self.both = both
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


def head_names(prefix):
    return [[f"{prefix}.R{r}{c}.final" for c in range(3)] for r in range(3)]


def eye_translation(eye, prefix):
    return [f"{prefix}{eye}.t{r}" for r in range(3)]


def fixed_registers(layers):
    fixed = {}
    for prefix, offset in (("H", 0), ("I", ALT_BIT)):
        rotation = head_names(prefix)
        for r in range(3):
            for c in range(3):
                fixed[rotation[r][c]] = HEAD_BASE + offset + 3 * r + c
    for eye in range(EYES):
        for prefix, offset in (("X", 0), ("E", ALT_BIT)):
            translation = eye_translation(eye, prefix)
            for r in range(3):
                fixed[translation[r]] = EYE_T_BASE[eye] + offset + r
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
# Per-frame program: head-locked copies, layer rotations, inverses and scales
# -----------------------------------------------------------------------------
def frame_program(layers):
    program = Program()

    # Identity in place of the head rotation, from H0 of layer 0, which is
    # always finite, times zero
    identity = head_names("I")
    for r in range(3):
        for c in range(3):
            program.fma(identity[r][c], cfg("H0"), const("ZERO"),
                        const("ONE") if r == c else const("ZERO"), group=0)

    # Eye positions in head space
    for eye in range(EYES):
        translation = eye_translation(eye, "E")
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
# Per-slice program: head rotation, eye origins in world, layer-from-eye
# transforms
# -----------------------------------------------------------------------------
# Eye space has the head's axes, so the rotation of a layer's transform is the
# same for both eyes. It is formed once and written to both eyes' entries, and
# only the translation is formed per eye.
def slice_program(layers):
    program = Program()
    head = head_names("H")
    quat = [cfg("HEAD_QX"), cfg("HEAD_QY"), cfg("HEAD_QZ"), cfg("HEAD_QW")]
    program.rotation(quat, head, group=0)

    # Eye origins in world: X_e = H e + h
    for eye in range(EYES):
        origin = eye_translation(eye, "X")
        for i in range(3):
            tag = f"X{eye}.acct{i}"
            program.fma(tag + "a", cfg("EYE_PX"), reg(head[i][0]), pose(i), eye=eye, group=1)
            program.fma(tag + "b", cfg("EYE_PY"), reg(head[i][1]), reg(tag + "a"),
                        eye=eye, group=1)
            program.fma(origin[i], cfg("EYE_PZ"), reg(head[i][2]), reg(tag + "b"),
                        eye=eye, group=1)

    for layer in range(layers):
        kw = {"layer": layer, "group": 2 + layer}
        rotation, inverse_t, scale, offset = layer_names(layer)
        tag = f"N.{layer}"
        unscaled = [[f"{tag}.R{i}{j}" for j in range(3)] for i in range(3)]

        # Unscaled rotation A^-1 H, both eyes, written transposed as the bound
        for i in range(3):
            for j in range(3):
                acc = f"{tag}.acc{i}{j}"
                program.fma(acc + "a", reg(rotation[0][i]), reg(head[0][j], alt=True),
                            const("ZERO"), **kw)
                program.fma(acc + "b", reg(rotation[1][i]), reg(head[1][j], alt=True),
                            reg(acc + "a"), **kw)
                program.fma(unscaled[i][j], reg(rotation[2][i]), reg(head[2][j], alt=True),
                            reg(acc + "b"), word=12 + 4 * j + i, both=True, **kw)

        # Unscaled translation A^-1 X_e + inverse translation, per eye
        eye_t = []
        for eye in range(EYES):
            origin = eye_translation(eye, "X")
            names = [f"{tag}.e{eye}.t{i}" for i in range(3)]
            for i in range(3):
                acc = f"{tag}.e{eye}.acct{i}"
                program.fma(acc + "a", reg(rotation[0][i]), reg(origin[0], alt=True),
                            reg(inverse_t[i]), eye=eye, **kw)
                program.fma(acc + "b", reg(rotation[1][i]), reg(origin[1], alt=True),
                            reg(acc + "a"), eye=eye, **kw)
                program.fma(names[i], reg(rotation[2][i]), reg(origin[2], alt=True),
                            reg(acc + "b"), word=12 + 4 * i + 3, eye=eye, **kw)
            eye_t.append(names)

        # Scaled transform for the lanes
        for i in range(3):
            for j in range(3):
                program.fma(None, reg(scale[i]), reg(unscaled[i][j]), const("ZERO"),
                            word=4 * i + j, both=True, **kw)
        for eye in range(EYES):
            for i in range(3):
                addend = reg(offset[i]) if i < 2 else const("ZERO")
                program.fma(None, reg(scale[i]), reg(eye_t[eye][i]), addend,
                            word=4 * i + 3, eye=eye, **kw)
    return program


# -----------------------------------------------------------------------------
# List scheduling and register allocation
# -----------------------------------------------------------------------------
def writes_eye(op, eye):
    return op is not None and op.word is not None and (op.both or op.eye == eye)


def schedule(program, latency, fixed, temp_base, reg_limit, origin_latency):
    producer = {}
    for op in program.ops:
        op.order_preds = []
        op.order_succs = []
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

    # The table takes the words of one entry of an eye before any word of its
    # next, and the next entry's last word must come origin_latency cycles
    # after this one's. Every write of an entry therefore waits for the
    # previous entry of the same eye by the gap below.
    entry_gap = max(1, origin_latency - (TABLE_WORDS - 1))
    for eye in range(EYES):
        entries = {}
        for op in program.ops:
            if writes_eye(op, eye):
                entries.setdefault(op.layer, []).append(op)
        layers = sorted(entries)
        for first, second in zip(layers, layers[1:]):
            for pred in entries[first]:
                for succ in entries[second]:
                    pred.order_succs.append(succ)
                    succ.order_preds.append(pred)

    # Height: longest path to any sink
    for op in reversed(program.ops):
        op.height = max([latency + succ.height for succ in op.succs] +
                        [entry_gap + succ.height for succ in op.order_succs] + [latency])

    waiting = {id(op): len(op.preds) + len(op.order_preds) for op in program.ops}
    earliest = {id(op): 0 for op in program.ops}
    ready = []
    for index, op in enumerate(program.ops):
        op.index = index
        if waiting[id(op)] == 0:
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
            for succ, step in ([(s, latency) for s in op.succs] +
                               [(s, entry_gap) for s in op.order_succs]):
                waiting[id(succ)] -= 1
                earliest[id(succ)] = max(earliest[id(succ)], cycle + step)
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
        writes = [op for op in slots if writes_eye(op, eye)]
        for start in range(0, len(writes), TABLE_WORDS):
            entry = writes[start:start + TABLE_WORDS]
            if len({op.layer for op in entry}) != 1 or len({op.word for op in entry}) != TABLE_WORDS:
                raise SystemExit("table entries of one eye are not written one at a time")

    # The table forms each entry's origin after its last word, which takes
    # TABLE_ORIGIN_LATENCY cycles before the next entry of that eye may end.
    for eye in range(EYES):
        ends = [op.issue for op in slots if writes_eye(op, eye)]
        ends = ends[TABLE_WORDS - 1::TABLE_WORDS]
        for first, second in zip(ends, ends[1:]):
            if second - first < origin_latency:
                raise SystemExit(f"entries of eye {eye} end {second - first} cycles apart, "
                                 f"the table needs {origin_latency}")

    # Markers: the last table write of each eye, the last operation. A write
    # to both eyes marks both, so it must end both eyes or neither.
    finals = []
    for eye in range(EYES):
        writes = [op for op in slots if writes_eye(op, eye)]
        if writes:
            writes[-1].eye_done = True
            finals.append(writes[-1])
    for op in finals:
        if op.both and any(other is not op for other in finals):
            raise SystemExit("a write to both eyes ends one eye only")
    if len(finals) == EYES and finals[0].issue > finals[1].issue:
        raise SystemExit("the right eye ends before the left")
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
        fields["table_both"] = int(op.both)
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
