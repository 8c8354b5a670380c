"""Register map agreement: the C header, the SystemVerilog package (and the few constants
the control block keeps locally) and the testbench's map carry the same offsets, fields,
encodings and reset values; the channel page fits its stride (design review R19)."""
import re
import sys
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))

import fdm_cfg  # noqa: E402

HEADER = ROOT / "include" / "fdm_regs.h"
PKG = ROOT / "rtl" / "fdm_pkg.sv"
WB = ROOT / "rtl" / "fdm_wb.sv"

# header channel register -> package localparam
CH_PAIRS = {
    "CTRL": "ChCtrl", "STATUS": "ChStatus", "ERR_INDEX": "ChErrIndex",
    "RING_BASE_LO": "ChRingBaseLo", "RING_BASE_HI": "ChRingBaseHi", "RING_LOG2": "ChRingLog2",
    "TAIL": "ChTail", "HEAD": "ChHead", "RUNT_MIN": "ChRuntMin", "IDLE_GAP": "ChIdleGap",
    "MAX_BURST": "ChMaxBurst", "IRQ_COUNT": "ChIrqCount", "IRQ_TIME": "ChIrqTime",
    "CNT_PROTO": "ChCntProto", "CNT_KEEP": "ChCntKeep", "CNT_TRUNC": "ChCntTrunc",
    "CNT_NO_TLAST": "ChCntNoTlast", "CNT_DROP_NODESC": "ChCntDropNodesc",
    "CNT_DROP_RUNT": "ChCntDropRunt", "CNT_DROP_BEHIND": "ChCntDropBehind",
}
GLB_PAIRS = {
    "ID": "RegId", "VERSION": "RegVersion", "CAPS0": "RegCaps0", "CAPS1": "RegCaps1",
    "IRQ_STATUS": "RegIrqStatus", "IRQ_ENABLE": "RegIrqEnable", "TIME_PRE": "RegTimePre",
    "GLB_ERR": "RegGlbErr",
}
STATES = {"DISABLED": "StDisabled", "RUNNING": "StRunning", "PAUSED": "StPaused",
          "HALTED": "StHalted", "DRAINING": "StDraining"}
CAUSES = {
    "NONE": "CauseNone", "DATA_SLVERR": "CauseDataSlverr", "DATA_DECERR": "CauseDataDecerr",
    "REC_SLVERR": "CauseRecSlverr", "REC_DECERR": "CauseRecDecerr",
    "RD_SLVERR": "CauseRdSlverr", "RD_DECERR": "CauseRdDecerr", "RD_LAST": "CauseRdLast",
    "DESC_UNOWNED": "CauseDescUnowned", "DESC_ZERO_LEN": "CauseDescZeroLen",
    "DESC_ALIGN": "CauseDescAlign", "DESC_RANGE": "CauseDescRange",
    "RING_OVERRUN": "CauseRingOverrun",
}
REG_BYTES = 4


def _c_value(text):
    """Value of a constant C expression made of literals, shifts and ors."""
    expr = re.sub(r"\b(0x[0-9a-fA-F]+|\d+)[uUlL]*\b", r"\1", text)
    assert re.fullmatch(r"[\s0-9a-fA-Fx()<>|+]*", expr), f"unexpected expression {text!r}"
    return eval(expr, {"__builtins__": {}})  # literals and operators only, checked above


def _sv_value(text):
    text = text.strip().replace("_", "")
    m = re.fullmatch(r"(\d+)?'([hdbHDB])([0-9a-fA-F]+)", text)
    if m:
        return int(m.group(3), {"h": 16, "d": 10, "b": 2}[m.group(2).lower()])
    if re.fullmatch(r"\d+", text):
        return int(text)
    raise ValueError(f"not a literal: {text!r}")


@pytest.fixture(scope="module")
def header():
    text = re.sub(r"/\*.*?\*/", "", HEADER.read_text(), flags=re.S)
    defines = {}
    for name, value in re.findall(r"^#define[ \t]+(FDM_\w+)[ \t]+(.+?)[ \t]*$", text, re.M):
        value = re.sub(r"\bFDM_\w+\b", lambda m: str(defines.get(m.group(0), m.group(0))), value)
        try:
            defines[name] = _c_value(value)
        except AssertionError:
            continue  # function-like macros are checked through their parts
    return defines


def _localparams(path):
    text = re.sub(r"//.*", "", path.read_text())
    params = {}
    for name, value in re.findall(r"localparam\s+[^=;]*?\b(\w+)\s*=\s*([^;]+);", text):
        try:
            params[name] = _sv_value(value)
        except ValueError:
            pass
    for name, value in re.findall(r"\b(St\w+|Cause\w+)\s*=\s*([0-9]+'[dhb][0-9a-fA-F]+)", text):
        params[name] = _sv_value(value)
    return params, text


@pytest.fixture(scope="module")
def pkg():
    return _localparams(PKG)


def _struct_fields(text, name):
    """Field names of a packed struct, most significant first."""
    m = re.search(r"typedef struct packed \{(.*?)\}\s*" + name + r"\s*;", text, re.S)
    assert m, f"struct {name} not found"
    return re.findall(r"logic\s+(?:\[[^\]]*\]\s*)?(\w+)\s*;", m.group(1))


def test_identity(header, pkg):
    params, _ = pkg
    assert header["FDM_WB_ADDR_BITS"] == params["WbAddrBits"]
    assert header["FDM_ID_VALUE"] == params["FdmIdValue"] == fdm_cfg.ID_VALUE
    assert header["FDM_VERSION"] == params["FdmVersion"] == fdm_cfg.VERSION_VALUE


@pytest.mark.parametrize("name", GLB_PAIRS)
def test_global_offsets(header, pkg, name):
    params, _ = pkg
    offset = header[f"FDM_REG_{name}"]
    assert offset == params[GLB_PAIRS[name]] == getattr(fdm_cfg, f"REG_{name}")
    assert offset % REG_BYTES == 0
    assert offset + REG_BYTES <= header["FDM_CH_BASE"], "global register inside the channel pages"


@pytest.mark.parametrize("name", CH_PAIRS)
def test_channel_offsets(header, pkg, name):
    params, _ = pkg
    offset = header[f"FDM_CH_{name}"]
    assert offset == params[CH_PAIRS[name]] == fdm_cfg.CH_REGS[name]
    assert offset % REG_BYTES == 0


def test_offsets_are_unique(header):
    glb = [header[f"FDM_REG_{n}"] for n in GLB_PAIRS]
    chan = [header[f"FDM_CH_{n}"] for n in CH_PAIRS]
    assert len(set(glb)) == len(glb)
    assert len(set(chan)) == len(chan)
    assert set(CH_PAIRS) == set(fdm_cfg.CH_REGS), "testbench map has other channel registers"


def test_channel_page_fits_stride(header, pkg):
    """R19: every channel register lies inside one stride, so pages never overlap, and
    the pages of the largest configuration fit the Wishbone address space."""
    params, _ = pkg
    stride = header["FDM_CH_STRIDE"]
    assert stride == params["ChStride"] == fdm_cfg.CH_STRIDE
    assert header["FDM_CH_BASE"] == params["ChBase"] == fdm_cfg.CH_BASE
    top = max(header[f"FDM_CH_{n}"] for n in CH_PAIRS) + REG_BYTES
    assert top <= stride, f"channel page needs {top:#x} bytes, stride {stride:#x}"
    assert stride & (stride - 1) == 0, "stride is a power of two (page decode by address bits)"
    # the package's channel offsets are 7 bits wide: exactly one 0x80 page
    _, text = pkg
    widths = re.findall(r"localparam logic \[(\d+):0\] Ch(?:Ctrl|Status|ErrIndex)\b", text)
    assert widths and all((1 << (int(w) + 1)) == stride for w in widths)
    max_ch = max(cfg.num_ch for cfg in fdm_cfg.CFGS.values())
    end = header["FDM_CH_BASE"] + stride * max_ch
    assert end <= 1 << header["FDM_WB_ADDR_BITS"], f"{max_ch} pages end at {end:#x}"


def test_ctrl_fields(header, pkg):
    params, _ = pkg
    assert header["FDM_CTRL_ENABLE_BIT"] == params["CtrlEnableBit"]
    assert header["FDM_CTRL_STALL_BIT"] == params["CtrlStallBit"]
    assert header["FDM_CTRL_SR_BIT"] == params["CtrlSrBit"]
    assert header["FDM_CTRL_WEIGHT_LSB"] == params["CtrlWeightLsb"] == fdm_cfg.CTRL_WEIGHT_LSB
    assert header["FDM_CTRL_WEIGHT_MASK"] == ((1 << params["WeightBits"]) - 1) << params["CtrlWeightLsb"]
    assert header["FDM_CTRL_ENABLE"] == 1 << params["CtrlEnableBit"] == fdm_cfg.CTRL_ENABLE
    assert header["FDM_CTRL_STALL"] == 1 << params["CtrlStallBit"] == fdm_cfg.CTRL_STALL
    assert header["FDM_CTRL_SR"] == 1 << params["CtrlSrBit"] == fdm_cfg.CTRL_SOFT_RESET
    bits = [header["FDM_CTRL_ENABLE"], header["FDM_CTRL_STALL"], header["FDM_CTRL_SR"],
            header["FDM_CTRL_WEIGHT_MASK"]]
    assert sum(bits) == bits[0] | bits[1] | bits[2] | bits[3], "CTRL fields overlap"


def test_status_fields_hold_the_encodings(header, pkg):
    _, text = pkg
    state_bits = int(re.search(r"typedef enum logic \[(\d+):0\]\s*\{\s*StDisabled", text).group(1)) + 1
    cause_bits = int(re.search(r"typedef enum logic \[(\d+):0\]\s*\{\s*CauseNone", text).group(1)) + 1
    state_mask = header["FDM_STATUS_STATE_MASK"] >> header["FDM_STATUS_STATE_LSB"]
    cause_mask = header["FDM_STATUS_CAUSE_MASK"] >> header["FDM_STATUS_CAUSE_LSB"]
    assert state_mask == (1 << state_bits) - 1
    assert cause_mask == (1 << cause_bits) - 1
    assert not header["FDM_STATUS_STATE_MASK"] & header["FDM_STATUS_CAUSE_MASK"]


@pytest.mark.parametrize("name", STATES)
def test_state_encoding(header, pkg, name):
    params, _ = pkg
    assert header[f"FDM_ST_{name}"] == params[STATES[name]] == int(fdm_cfg.State[name])


@pytest.mark.parametrize("name", CAUSES)
def test_cause_encoding(header, pkg, name):
    params, _ = pkg
    assert header[f"FDM_CAUSE_{name}"] == params[CAUSES[name]] == int(fdm_cfg.Cause[name])


def test_flags_and_record(header, pkg):
    params, text = pkg
    fields = _struct_fields(text, "fdm_flags_t")[::-1]  # least significant first
    for name in ("PROTO", "KEEP", "TRUNC", "NO_TLAST"):
        bit = fields.index(name.lower())
        assert header[f"FDM_FLAG_{name}"] == 1 << bit == int(fdm_cfg.Flag[name])
    assert header["FDM_DESC_OWN_BIT"] == params["DescOwnBit"]
    assert header["FDM_REC_DONE_BIT"] == params["RecDoneBit"]
    assert header["FDM_DESC_BYTES"] == params["RecBits"] // 8
    assert header["FDM_MAX_RING_LOG2"] == params["MaxRingLog2"] == (1 << params["Log2Bits"]) - 1


def test_glb_err_bits(header, pkg):
    _, text = pkg
    fields = _struct_fields(text, "fdm_glb_sts_t")[::-1]
    assert header["FDM_GLB_ERR_UNEXP_B_BIT"] == fields.index("unexp_b")
    assert header["FDM_GLB_ERR_UNEXP_R_BIT"] == fields.index("unexp_r")


def test_irq_and_time_fields(header):
    params, _ = _localparams(WB)
    assert header["FDM_IRQ_CPL_LSB"] == 0
    assert header["FDM_IRQ_ERR_LSB"] == params["IrqErrLsb"]
    max_ch = max(cfg.num_ch for cfg in fdm_cfg.CFGS.values())
    assert max_ch <= header["FDM_IRQ_ERR_LSB"] - header["FDM_IRQ_CPL_LSB"]
    assert header["FDM_IRQ_ERR_LSB"] + max_ch <= 32
    assert params["TimePreBits"] == 16  # TIME_PRE is a 16-bit field


def test_caps_fields(header):
    """CAPS0 holds four byte fields and CAPS1 two half-word fields, as the header names them."""
    lsbs0 = sorted(header[f"FDM_CAPS0_{n}_LSB"] for n in ("CHANNELS", "BEAT_BYTES", "ADDR_BITS", "WR_SLOTS"))
    assert lsbs0 == [0, 8, 16, 24] and header["FDM_CAPS0_FIELD_MASK"] == 0xFF
    lsbs1 = sorted(header[f"FDM_CAPS1_{n}_LSB"] for n in ("MAX_BURST", "RUNT_MIN"))
    assert lsbs1 == [0, 16] and header["FDM_CAPS1_FIELD_MASK"] == 0xFFFF
    for cfg in fdm_cfg.CFGS.values():
        assert cfg.max_burst_limit <= 0xFFFF and cfg.runt_min_limit <= 0xFFFF


def test_reset_values(header, pkg):
    params, _ = pkg
    assert header["FDM_DEF_MAX_BURST_BYTES"] == params["DefMaxBurstBytes"] == fdm_cfg.DEF_MAX_BURST
    assert header["FDM_DEF_WEIGHT"] == params["DefWeight"] == fdm_cfg.DEF_WEIGHT
    assert header["FDM_DEF_RUNT_MIN"] == params["DefRuntMin"] == fdm_cfg.DEF_RUNT_MIN
    assert header["FDM_DEF_IDLE_GAP"] == params["DefIdleGap"] == fdm_cfg.DEF_IDLE_GAP
    assert header["FDM_DEF_RING_LOG2"] == params["DefRingLog2"] == fdm_cfg.DEF_RING_LOG2
    assert header["FDM_DEF_TIME_PRE"] == 0
    assert header["FDM_DEF_IRQ_COUNT"] == 0 and header["FDM_DEF_IRQ_TIME"] == 0  # 0 = off
