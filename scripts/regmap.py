#!/usr/bin/env python3
"""Register map of Narmada-DBF and generator of its SV package, C header and table."""
import sys

# (name, offset, access, reset, description, [(field, msb, lsb, description)])
# Access: RO read-only, RW read-write, W1C write-one-to-clear, WO write-only (reads 0),
# CNT saturating counter (any write clears it), CMD write triggers an action.
BEAM_STRIDE = 0x40

REGS = [
    ("ID", 0x000, "RO", 0x4E444246, "Block identifier", []),
    ("CONFIG", 0x004, "RO", None, "Build sizes", [
        ("NUM_ELEM", 7, 0, "Number of elements"),
        ("NUM_BEAM", 15, 8, "Number of beams"),
        ("CAP_ROWS", 24, 16, "Number of capture buffer rows")]),
    ("CTRL", 0x008, "RW", 0x2, "Block control", [
        ("SOFT_RESET", 0, 0, "1 holds the datapath in soft reset"),
        ("AUTO_REALIGN", 1, 1, "Realign automatically on loss of alignment")]),
    ("CMD", 0x00C, "WO", 0, "One-shot commands, each bit acts when written 1", [
        ("REALIGN", 0, 0, "Drop alignment and realign at a later frame pulse"),
        ("SCHED_FLUSH", 1, 1, "Empty the command queue and the armed slots"),
        ("COV_LATCH", 2, 2, "Latch the exponential covariance estimate"),
        ("COV_RELEASE", 3, 3, "Release the held covariance readout copy")]),
    ("STATUS", 0x010, "RO", 0, "Block status", [
        ("ALIGNED", 0, 0, "Lanes aligned and the element stream valid"),
        ("SOFT_RESET", 1, 1, "Datapath in soft reset"),
        ("CAP_BUSY", 2, 2, "Capture state machine not idle")]),
    ("IRQ_STATUS", 0x014, "W1C", 0, "Interrupt status, sticky", [
        ("BEAM_DROP", 3, 0, "Beam beat dropped, one bit per beam"),
        ("LATE_CMD", 4, 4, "Command discarded as late"),
        ("LANE_ERROR", 5, 5, "Marker or valid error on a lane"),
        ("ALIGN_LOST", 6, 6, "Alignment lost"),
        ("ALIGNED", 7, 7, "Alignment achieved"),
        ("GUARD_TRIP", 11, 8, "Divergence guard tripped, one bit per beam"),
        ("CAP_DONE", 12, 12, "Capture, drain or fill finished"),
        ("CAP_AXI_ERR", 13, 13, "AXI error response"),
        ("COV_READY", 14, 14, "Covariance result latched"),
        ("SNAP_DROP", 15, 15, "Snapshot dropped"),
        ("CAS_LINK_ERR", 16, 16, "Cascade link error or incomplete beat"),
        ("CAS_FAULT", 17, 17, "A cascade fault tripped a beam (last chip)")]),
    ("IRQ_ENABLE", 0x018, "RW", 0, "Interrupt enable, same bits as IRQ_STATUS", [
        ("ENABLE", 17, 0, "Enable per status bit")]),
    ("INDEX_LO", 0x020, "RO", 0, "Current sample index, low word; reading it captures INDEX_HI", []),
    ("INDEX_HI", 0x024, "RO", 0, "Sample index high word captured by the last INDEX_LO read", []),
    ("FRAME_INDEX_LO", 0x028, "RO", 0, "Index of the last frame start, low word; reading it captures FRAME_INDEX_HI", []),
    ("FRAME_INDEX_HI", 0x02C, "RO", 0, "High word captured by the last FRAME_INDEX_LO read", []),
    ("IMM_INDEX_LO", 0x030, "RO", 0, "Index of the last immediate event, low word; reading it captures IMM_INDEX_HI", []),
    ("IMM_INDEX_HI", 0x034, "RO", 0, "High word captured by the last IMM_INDEX_LO read", []),
    ("IMM_EVENT", 0x038, "CMD", 0, "Immediate event in the CMD_OP format, placed on the next free beat", []),

    ("ING_CFG", 0x040, "RW", 0x0, "Ingest configuration", [
        ("RELEASE_DELAY", 3, 0, "Clocks from the frame pulse to the release")]),
    ("FRAME_PERIOD", 0x044, "RW", 0x0, "Frame period in clocks, 0 disables the marker check", [
        ("PERIOD", 15, 0, "Clocks between lane frame markers")]),
    ("ELEM_MASK", 0x048, "RW", 0x0, "Element mask, 1 masks a lane", [
        ("MASK", 15, 0, "One bit per element")]),
    ("LANE_MARKER_ERR", 0x04C, "W1C", 0, "Sticky marker error per lane", [("LANE", 15, 0, "")]),
    ("LANE_VALID_ERR", 0x050, "W1C", 0, "Sticky valid error per lane", [("LANE", 15, 0, "")]),
    ("LANE_OVR", 0x054, "W1C", 0, "Sticky overrange per lane", [("LANE", 15, 0, "")]),

    ("BEAM_CFG", 0x080, "RW", 0xF, "Beam b at 0x080 + 4b: combiner output shift", [
        ("SHIFT", 4, 0, "Right shift of the combiner sum before rounding")]),

    ("MARKER_ERR_CNT", 0x100, "CNT", 0, "Lane l at 0x100 + 4l: marker errors", []),
    ("VALID_ERR_CNT", 0x140, "CNT", 0, "Lane l at 0x140 + 4l: valid errors", []),
    ("OVR_CNT", 0x180, "CNT", 0, "Lane l at 0x180 + 4l: samples at full scale", []),
    ("BEAM_DROP_CNT", 0x1C0, "CNT", 0, "Beam b at 0x1C0 + 4b: dropped beats", []),
    ("BEAM_SAT_CNT", 0x1D0, "CNT", 0, "Beam b at 0x1D0 + 4b: saturated output samples", []),
    ("EQ_SAT_CNT", 0x1E0, "CNT", 0, "Clocks with a saturated calibrated sample", []),
    ("ALIGN_CNT", 0x1E4, "CNT", 0, "Alignments achieved", []),
    ("SNAP_DROP_CNT", 0x1E8, "CNT", 0, "Snapshots dropped", []),
    ("LATE_CMD_CNT", 0x1EC, "CNT", 0, "Commands discarded as late", []),
    ("PUSH_REJECT_CNT", 0x1F0, "CNT", 0, "Pushes rejected", []),
    ("EVENT_CNT", 0x1F4, "CNT", 0, "Scheduled events fired", []),
    ("COV_MISSED_CNT", 0x1F8, "CNT", 0, "Covariance blocks finished while the readout was held", []),

    ("SCHED_LOOKAHEAD", 0x200, "RW", 0x400, "Lookahead window in samples", [
        ("SAMPLES", 15, 0, "Arm the head this many samples before its index")]),
    ("CMD_INDEX_LO", 0x204, "RW", 0, "Index of the next pushed command, low word", []),
    ("CMD_INDEX_HI", 0x208, "RW", 0, "Index of the next pushed command, high word", []),
    ("CMD_OP", 0x20C, "CMD", 0, "Writing pushes the command at CMD_INDEX", [
        ("OPCODE", 3, 0, "Opcode"),
        ("BEAM", 5, 4, "Beam of an engine-control command"),
        ("PAGE", 6, 6, "Page of an engine-control command"),
        ("CLEAR_WA", 7, 7, "Clear wa with an engine-control command"),
        ("RUN", 9, 8, "0 keep, 1 freeze, 2 thaw"),
        ("MASK", 31, 16, "Beam mask (bank swap) or element mask (mask set)")]),
    ("SCHED_STATUS", 0x210, "RO", 0, "Queue level and armed slots", [
        ("LEVEL", 5, 0, "Commands in the queue"),
        ("ARMED", 31, 16, "Armed slots: bank 0-3, engine 4-7, equalizer 8, mask 9, capture 10")]),
    ("SCHED_NEXT_LO", 0x214, "RO", 0xFFFFFFFF, "Index of the head, low word; reading it captures the high word", []),
    ("SCHED_NEXT_HI", 0x218, "RO", 0xFFFFFFFF, "Index of the head, high word", []),

    ("ENG_CTRL", 0x300, "RW", 0, "Adaptation control", [
        ("SNAP_EN", 0, 0, "Snapshot former enabled"),
        ("TRAJ_PER_UPDATE", 1, 1, "Offer a trajectory record per update instead of per commit")]),
    ("SNAP_INTERVAL", 0x304, "RW", 0x100, "Snapshot interval in clocks", [
        ("CLOCKS", 15, 0, "Clocks between snapshots, 8 or more")]),
    ("SNAP_NEXT_LO", 0x308, "RW", 0, "Index of the next snapshot, low word", []),
    ("SNAP_NEXT_HI", 0x30C, "RW", 0, "High word; writing it loads the 64-bit next index", []),
    ("PAGE_CMD", 0x310, "CMD", 0, "Column staging transfer, PREADY low until done", [
        ("WORD", 5, 0, "Word of the page"),
        ("PAGE", 8, 8, "Page of the beam"),
        ("BEAM", 13, 12, "Beam"),
        ("READ", 31, 31, "1 reads the word into staging, 0 writes staging to the word")]),

    ("AD_CFG", 0x400, "RW", 0x0000003F, "Beam b at 0x400 + 0x40b: adaptation setup", [
        ("NUM_AUX", 5, 0, "L, the adaptive weights (64 - M)"),
        ("COMMIT_PERIOD", 15, 8, "K - 1"),
        ("AUTO_SWAP", 16, 16, "Swap on the clock after each commit")]),
    ("AD_STEP", 0x404, "RW", 0x04007063, "Step settings", [
        ("ACQ_MU", 3, 0, "k while acquiring"),
        ("ACQ_LEAK", 8, 4, "Leakage shift while acquiring, 0 off"),
        ("TRK_MU", 15, 12, "k while tracking"),
        ("TRK_LEAK", 20, 16, "Leakage shift while tracking, 0 off"),
        ("SMOOTH", 27, 24, "Power smoothing shift s")]),
    ("AD_ACQ_LEN", 0x408, "RW", 0x80, "Updates in acquisition", [("UPDATES", 15, 0, "")]),
    ("AD_DELTA", 0x40C, "RW", 0x100000, "Regularizer added to the power", []),
    ("AD_GUARD", 0x410, "RW", 0x100000, "Guard limit on the weight norm", []),
    ("AD_STATUS", 0x414, "RO", 0x9, "Beam engine status", [
        ("FROZEN", 0, 0, "Beam frozen"),
        ("PAGE", 1, 1, "Page in use"),
        ("TRIPPED", 2, 2, "Guard tripped since the last thaw"),
        ("ACQUIRING", 3, 3, "Acquisition setting in use")]),
    ("AD_UPDATE_CNT", 0x418, "CNT", 0, "Updates", []),
    ("AD_COMMIT_CNT", 0x41C, "CNT", 0, "Commits", []),
    ("AD_TRIP_CNT", 0x420, "CNT", 0, "Guard trips", []),
    ("AD_SWAP_INDEX_LO", 0x424, "RO", 0xFFFFFFFF, "Index of the first sample formed with the weights of the last engine commit that swapped itself live (auto-swap or guard), low word; reading it captures AD_SWAP_INDEX_HI; all ones until the first such swap", []),
    ("AD_SWAP_INDEX_HI", 0x428, "RO", 0xFFFFFFFF, "High word captured by the last AD_SWAP_INDEX_LO read of any beam", []),

    ("COV_CFG", 0x500, "RW", 0, "Covariance setup", [
        ("ENABLE", 0, 0, "Estimator running"),
        ("MODE", 1, 1, "0 block, 1 exponential"),
        ("SOURCE", 2, 2, "0 raw, 1 calibrated"),
        ("LOG2_BLOCK", 7, 4, "Block of 2^n snapshots"),
        ("EXP_SHIFT", 11, 8, "Exponential shift a")]),
    ("COV_INTERVAL", 0x504, "RW", 0x5, "Covariance snapshot every 2^v clocks", [
        ("LOG2_CLOCKS", 3, 0, "v, 5 to 15")]),
    ("COV_STATUS", 0x508, "RO", 0, "Covariance status", [
        ("HELD", 0, 0, "Readout copy held"),
        ("VALID", 1, 1, "A latched result exists")]),
    ("COV_INDEX_LO", 0x50C, "RO", 0, "Index of the last snapshot of the latched result, low word; reading it captures the high word", []),
    ("COV_INDEX_HI", 0x510, "RO", 0, "High word captured by the last COV_INDEX_LO read", []),

    ("CAP_CTRL", 0x600, "RW", 0, "Capture control", [
        ("MODE", 2, 0, "0 idle, 1 capture, 2 drain, 3 fill, 4 playback"),
        ("SOURCE", 5, 4, "0 raw, 1 calibrated, 2 beams, 3 trajectory"),
        ("ON_EVENT", 8, 8, "Start capture at the capture event")]),
    ("CAP_LANES", 0x604, "RW", 0xFFFF, "Lanes captured", [("MASK", 15, 0, "")]),
    ("CAP_LENGTH", 0x608, "RW", 0, "Rows to capture, drain or fill", [("ROWS", 8, 0, "")]),
    ("CAP_ADDR_LO", 0x60C, "RW", 0, "System memory address, low word", []),
    ("CAP_ADDR_HI", 0x610, "RW", 0, "System memory address, high word", []),
    ("CAP_START", 0x614, "CMD", 0, "Writing 1 starts the programmed mode, 2 stops it", []),
    ("CAP_STATUS", 0x618, "RO", 0, "Capture status", [
        ("BUSY", 0, 0, "Not idle"),
        ("DONE", 1, 1, "Last operation finished"),
        ("ERROR", 2, 2, "Last operation stopped on an AXI error"),
        ("RESP", 5, 4, "Failing response")]),
    ("CAP_ERR_ADDR_LO", 0x61C, "RO", 0, "Failing address, low word", []),
    ("CAP_ERR_ADDR_HI", 0x620, "RO", 0, "Failing address, high word", []),

    ("CAS_CTRL", 0x700, "RW", 0, "Cascade control, written only in soft reset", [
        ("ROLE", 1, 0, "0 standalone, 1 first, 2 middle, 3 last")]),
    ("CAS_LAG", 0x704, "RW", 0, "Alignment delay of the local partial beams, written only in soft reset", [
        ("BEATS", 6, 0, "Beats of delay, 0 to 127")]),
    ("CAS_OFFSET_LO", 0x708, "RO", 0, "Hop offset (upstream index minus local index), low word; reading it captures CAS_OFFSET_HI", []),
    ("CAS_OFFSET_HI", 0x70C, "RO", 0, "High word captured by the last CAS_OFFSET_LO read", []),
    ("CAS_STATUS", 0x710, "RO", 0, "Cascade link status", [
        ("ALIGNED", 0, 0, "Partial-sum link aligned"),
        ("LAG_VALID", 1, 1, "A lag has been measured since rst_n"),
        ("LAG", 15, 8, "Lag measured at the last upstream frame marker, in clocks")]),
    ("CAS_APPLY_LEAD", 0x714, "RW", 0x60, "Apply lead of update records, written only in soft reset", [
        ("LEAD", 15, 0, "Clocks from a decision of the last chip to the apply index")]),
    ("CAS_TIMEOUT", 0x718, "RW", 0x00E00070, "Record time-outs, written only in soft reset", [
        ("MERGE", 15, 0, "Clocks a record waits at a merge for its partner"),
        ("HOLD", 31, 16, "Clocks a pass waits for its update record")]),

    ("CAS_INCOMPLETE_CNT", 0x740, "CNT", 0, "Beam b at 0x740 + 4b: beats formed without the upstream partial", []),
    ("CAS_MISSING_CNT", 0x750, "CNT", 0, "Local beats that found no upstream beat while aligned", []),
    ("CAS_LATE_CNT", 0x754, "CNT", 0, "Upstream beats that arrived after their local beat", []),
    ("CAS_INDEX_ERR_CNT", 0x758, "CNT", 0, "Upstream beats that failed the index check", []),
    ("CAS_MARKER_LOST_CNT", 0x75C, "CNT", 0, "Upstream frame markers lost or misplaced", []),
    ("CAS_ALIGN_CNT", 0x760, "CNT", 0, "Partial-sum link alignments achieved", []),
    ("CAS_SEQ_ERR_CNT", 0x764, "CNT", 0, "Record words out of sequence on the partial-sum link", []),
    ("CAS_RET_SEQ_ERR_CNT", 0x768, "CNT", 0, "Record words out of sequence on the return link", []),
    ("CAS_REC_DROP_CNT", 0x76C, "CNT", 0, "Records and words discarded by a receiver or at a hop, and dropped snapshots that found the drop queue full", []),
    ("CAS_STALE_CNT", 0x770, "CNT", 0, "Stale upstream records discarded at the merge", []),
    ("CAS_DISAGREE_CNT", 0x774, "CNT", 0, "Trip requests formed at this chip's merge", []),
    ("CAS_MERGE_TIMEOUT_CNT", 0x778, "CNT", 0, "Records popped alone by the merge time-out", []),
    ("CAS_LATE_UPDATE_CNT", 0x77C, "CNT", 0, "Update records taken at or after their apply index", []),
    ("CAS_HOLD_TIMEOUT_CNT", 0x780, "CNT", 0, "Passes given up for want of an update record", []),
    ("CAS_FAULT_CNT", 0x784, "CNT", 0, "Trips decided on a trip request (last chip)", []),
]

# (name, base, words, access, description)
WINDOWS = [
    ("WIN_WEIGHT_SHADOW", 0x01000, 256, "RW", "Shadow weights, word 64b + 4e + t"),
    ("WIN_WEIGHT_ACTIVE", 0x01400, 256, "RO", "Active weights, same order"),
    ("WIN_EQ_SHADOW", 0x01800, 128, "RW", "Shadow equalizer coefficients, word 8e + tap"),
    ("WIN_EQ_ACTIVE", 0x01A00, 128, "RO", "Active equalizer coefficients"),
    ("WIN_STAGING", 0x02000, 64, "RW", "Column staging, word 4e + t"),
    ("WIN_COV", 0x03000, 272, "RO", "Covariance readout"),
    ("WIN_CAPTURE", 0x20000, 32768, "RW", "Capture buffer"),
]

ADDR_WIDTH = 18
PER_BEAM = {"AD_CFG", "AD_STEP", "AD_ACQ_LEN", "AD_DELTA", "AD_GUARD", "AD_STATUS",
            "AD_UPDATE_CNT", "AD_COMMIT_CNT", "AD_TRIP_CNT", "AD_SWAP_INDEX_LO", "AD_SWAP_INDEX_HI"}
ARRAYS = {"BEAM_CFG": (4, 4), "MARKER_ERR_CNT": (16, 4), "VALID_ERR_CNT": (16, 4),
          "OVR_CNT": (16, 4), "BEAM_DROP_CNT": (4, 4), "BEAM_SAT_CNT": (4, 4),
          "CAS_INCOMPLETE_CNT": (4, 4)}
for name in PER_BEAM:
    ARRAYS[name] = (4, BEAM_STRIDE)

HEADER = "generated by scripts/regmap.py, do not edit"


def sv_name(name):
    return "".join(part.capitalize() for part in name.lower().split("_"))


def emit_sv(out):
    out.write(f"// Narmada-DBF register map, {HEADER}\n")
    out.write("package ndb_regmap_pkg;\n\n")
    out.write(f"  localparam int unsigned AddrWidth = {ADDR_WIDTH};\n")
    out.write(f"  localparam int unsigned BeamStride = 'h{BEAM_STRIDE:X};\n\n")
    for name, offset, access, reset, _, fields in REGS:
        out.write(f"  localparam logic [AddrWidth-1:0] Addr{sv_name(name)} = 'h{offset:05X};\n")
        if reset is not None and access in ("RW", "RO"):
            out.write(f"  localparam logic [31:0] Reset{sv_name(name)} = 32'h{reset:08X};\n")
        for field, msb, lsb, _ in fields:
            out.write(f"  localparam int unsigned {sv_name(name)}{sv_name(field)}Lsb = {lsb};\n")
            out.write(f"  localparam int unsigned {sv_name(name)}{sv_name(field)}Width = {msb - lsb + 1};\n")
    out.write("\n")
    for name, base, words, _, _ in WINDOWS:
        out.write(f"  localparam logic [AddrWidth-1:0] {sv_name(name)}Base = 'h{base:05X};\n")
        out.write(f"  localparam int unsigned {sv_name(name)}Words = {words};\n")
    out.write("\nendpackage\n")


def emit_c(out):
    out.write(f"/* Narmada-DBF registers, {HEADER} */\n")
    out.write("#ifndef NDB_REGS_H\n#define NDB_REGS_H\n\n")
    out.write(f"#define NDB_BEAM_STRIDE 0x{BEAM_STRIDE:X}u\n\n")
    for name, offset, access, reset, _, fields in REGS:
        if name in ARRAYS:
            count, stride = ARRAYS[name]
            out.write(f"#define NDB_{name}(n) (0x{offset:05X}u + (n) * 0x{stride:X}u)\n")
        else:
            out.write(f"#define NDB_{name} 0x{offset:05X}u\n")
        if reset is not None and access in ("RW", "RO"):
            out.write(f"#define NDB_{name}_RESET 0x{reset:08X}u\n")
        for field, msb, lsb, _ in fields:
            mask = ((1 << (msb - lsb + 1)) - 1) << lsb
            out.write(f"#define NDB_{name}_{field}_SHIFT {lsb}u\n")
            out.write(f"#define NDB_{name}_{field}_MASK 0x{mask:08X}u\n")
    out.write("\n")
    for name, base, words, _, _ in WINDOWS:
        out.write(f"#define NDB_{name} 0x{base:05X}u\n#define NDB_{name}_WORDS {words}u\n")
    out.write("\n#endif\n")


def emit_rst(out):
    out.write(f".. {HEADER}\n\n")
    out.write(".. list-table:: Registers\n   :header-rows: 1\n   :widths: 22 10 8 12 48\n\n")
    out.write("   * - Register\n     - Offset\n     - Access\n     - Reset\n     - Fields\n")
    for name, offset, access, reset, desc, fields in REGS:
        where = f"0x{offset:05X}"
        if name in ARRAYS:
            count, stride = ARRAYS[name]
            where += f" + 0x{stride:X}n"
        reset_text = "see text" if reset is None else f"0x{reset:X}"
        parts = [desc + "."]
        for field, msb, lsb, fdesc in fields:
            bits = f"[{msb}]" if msb == lsb else f"[{msb}:{lsb}]"
            parts.append(f"``{field}`` {bits} {fdesc}".rstrip())
        out.write(f"   * - ``{name}``\n     - {where}\n     - {access}\n     - {reset_text}\n")
        out.write("     - " + " | ".join(parts) + "\n")
    out.write("\n.. list-table:: Memory windows\n   :header-rows: 1\n\n")
    out.write("   * - Window\n     - Base\n     - Words\n     - Access\n     - Contents\n")
    for name, base, words, access, desc in WINDOWS:
        out.write(f"   * - ``{name}``\n     - 0x{base:05X}\n     - {words}\n     - {access}\n     - {desc}\n")


def main():
    root = sys.argv[1] if len(sys.argv) > 1 else "."
    with open(f"{root}/rtl/pkg/ndb_regmap_pkg.sv", "w") as out:
        emit_sv(out)
    with open(f"{root}/include/ndb_regs.h", "w") as out:
        emit_c(out)
    with open(f"{root}/doc/registers.rst", "w") as out:
        emit_rst(out)


if __name__ == "__main__":
    main()
