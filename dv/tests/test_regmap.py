"""Register map agreement: the outputs generated from regs/fdm.rdl (C headers, RTL package,
testbench constants) match the description in both configurations, and the hand-written
encodings, record layout and RTL widths beside them agree with it (design review R19)."""
import re
import shutil
import subprocess
import sys
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "regs"))

import fdm_cfg  # noqa: E402
import fdm_regs  # noqa: E402
import gen_regs  # noqa: E402
from systemrdl.node import RegNode  # noqa: E402

PKG = ROOT / "rtl" / "fdm_pkg.sv"
REGS_PKG = ROOT / "rtl" / "fdm_regs_pkg.sv"
WB = ROOT / "rtl" / "fdm_wb.sv"
DEFS_H = ROOT / "include" / "fdm_defs.h"
HEADERS = {"main": ("fdm_regs.h", "fdm"), "min": ("fdm_regs_min.h", "fdm_min")}
REG_BYTES = 4


@pytest.fixture(scope="module")
def tops():
    return {cfg: gen_regs.elaborate(HEADERS[cfg][1], params)
            for cfg, (_, params) in gen_regs.CONFIGS.items()}


def _sv_value(text):
    text = text.strip().replace("_", "")
    m = re.fullmatch(r"(\d+)?'([hdbHDB])([0-9a-fA-F]+)", text)
    if m:
        return int(m.group(3), {"h": 16, "d": 10, "b": 2}[m.group(2).lower()])
    if re.fullmatch(r"\d+", text):
        return int(text)
    raise ValueError(f"not a literal: {text!r}")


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


def _c_defines(path):
    """Object-like macros whose value is a literal expression of shifts and ors."""
    text = re.sub(r"/\*.*?\*/", "", path.read_text(), flags=re.S)
    defines = {}
    for name, value in re.findall(r"^#define[ \t]+(FDM_\w+)[ \t]+(.+?)[ \t]*$", text, re.M):
        expr = re.sub(r"\b(0x[0-9a-fA-F]+|\d+)[uU]\b", r"\1", value)
        if re.fullmatch(r"[\s0-9a-fA-Fx()<|+]*", expr):
            defines[name] = eval(expr, {"__builtins__": {}})  # literals and operators only
    return defines


def _pages(top):
    glb = [n for n in top.children() if isinstance(n, RegNode)]
    chan = top.get_child_by_name("CH")
    return glb, chan, [n for n in chan.children() if isinstance(n, RegNode)]


def _camel(name):
    return "".join(part.capitalize() for part in name.lower().split("_"))


def _struct_fields(text, name):
    """Field names of a packed struct, most significant first."""
    m = re.search(r"typedef struct packed \{(.*?)\}\s*" + name + r"\s*;", text, re.S)
    assert m, f"struct {name} not found"
    return re.findall(r"logic\s+(?:\[[^\]]*\]\s*)?(\w+)\s*;", m.group(1))


def test_testbench_map_matches_description(tops):
    glb, chan, regs = _pages(tops["main"])
    assert fdm_regs.GLB_REGS == {r.inst_name: r.address_offset for r in glb}
    assert fdm_regs.CH_REGS == {r.inst_name: r.address_offset for r in regs}
    assert (fdm_cfg.CH_BASE, fdm_cfg.CH_STRIDE) == (chan.raw_address_offset, chan.array_stride)
    for cfg, top in tops.items():
        glb, _, regs = _pages(top)
        for reg in glb + regs:
            want = [(f.inst_name, f.lsb, f.width, f.get_property("sw").name,
                     f.get_property("reset") or 0) for f in reg.fields()]
            got = [row[:4] + (row[5],) for row in fdm_regs.FIELDS[cfg][reg.inst_name]]
            assert got == want, f"{cfg} {reg.inst_name}"


def test_rtl_package_matches_description(tops):
    params, _ = _localparams(REGS_PKG)
    glb, chan, regs = _pages(tops["main"])
    for reg in glb:
        assert params[gen_regs.SV_GLB[reg.inst_name]] == reg.address_offset, reg.inst_name
    for reg in regs:
        assert params["Ch" + _camel(reg.inst_name)] == reg.address_offset, reg.inst_name
    assert params["ChBase"] == chan.raw_address_offset
    assert params["ChStride"] == chan.array_stride
    assert params["FdmIdValue"] == fdm_cfg.ID_VALUE == 0x4644_4D41  # "FDMA"
    assert params["FdmVersion"] == fdm_cfg.VERSION_VALUE
    ctrl = chan.get_child_by_name("CTRL")
    for field, name in (("enable", "CtrlEnableBit"), ("stall", "CtrlStallBit"),
                        ("soft_reset", "CtrlSrBit"), ("weight", "CtrlWeightLsb")):
        assert params[name] == ctrl.get_child_by_name(field).lsb
    for (_, reg, field), name in ((k, v) for k, v in gen_regs.SV_RESETS.items() if k[0] == "CH"):
        assert params[name] == chan.get_child_by_name(reg).get_child_by_name(field).get_property("reset")


def test_encodings(tops):
    """State and cause codes: RDL enums, the RTL's enums and the software header."""
    params, _ = _localparams(PKG)
    defs = _c_defines(DEFS_H)
    status = _pages(tops["main"])[1].get_child_by_name("STATUS")
    for field, prefix, c_prefix in (("state", "St", "FDM_ST_"), ("cause", "Cause", "FDM_CAUSE_")):
        enum = status.get_child_by_name(field).get_property("encode")
        for member in enum:
            assert params[prefix + _camel(member.name)] == member.value, member.name
            assert defs[c_prefix + member.name] == member.value, member.name
        assert max(m.value for m in enum) < 1 << status.get_child_by_name(field).width
        rtl = {k for k in params if re.fullmatch(prefix + r"[A-Z]\w*", k)}
        assert len(rtl) == len(list(enum)), f"RTL has other {field} codes: {sorted(rtl)}"
    assert dict(fdm_cfg.State.__members__) == {m.name: fdm_cfg.State(m.value) for m in
                                               status.get_child_by_name("state").get_property("encode")}


def test_record_layout_and_flags():
    params, text = _localparams(PKG)
    defs = _c_defines(DEFS_H)
    fields = _struct_fields(text, "fdm_flags_t")[::-1]  # least significant first
    for name in ("PROTO", "KEEP", "TRUNC", "NO_TLAST"):
        bit = fields.index(name.lower())
        assert defs[f"FDM_FLAG_{name}"] == 1 << bit == int(fdm_cfg.Flag[name])
    assert defs["FDM_DESC_OWN_BIT"] == params["DescOwnBit"]
    assert defs["FDM_REC_DONE_BIT"] == params["RecDoneBit"]
    assert defs["FDM_DESC_BYTES"] == params["RecBits"] // 8
    assert defs["FDM_WB_ADDR_BITS"] == params["WbAddrBits"]
    assert defs["FDM_ID_VALUE"] == fdm_cfg.ID_VALUE


def test_limits_and_widths_per_configuration(tops):
    """CAPS reset values, IRQ and RING_BASE_HI widths, clamps: the description against the
    configuration table and the RTL's fixed widths."""
    params, text = _localparams(PKG)
    wb, _ = _localparams(WB)
    for cfg_name, top in tops.items():
        cfg = fdm_cfg.CFGS[cfg_name]
        rows = fdm_regs.FIELDS[cfg_name]
        caps0 = cfg.num_ch | cfg.beat_bytes << 8 | cfg.addr_bits << 16 | cfg.wr_slots << 24
        caps1 = cfg.max_burst_limit | cfg.runt_min_limit << 16
        assert fdm_cfg.reg_reset("CAPS0", cfg_name) == caps0
        assert fdm_cfg.reg_reset("CAPS1", cfg_name) == caps1
        for reg in ("IRQ_STATUS", "IRQ_ENABLE"):
            assert [(r[1], r[2]) for r in rows[reg]] == [(0, cfg.num_ch), (wb["IrqErrLsb"], cfg.num_ch)]
        assert [r[:2] for r in rows["GLB_ERR"]] == [
            (n, _struct_fields(text, "fdm_glb_sts_t")[::-1].index(n)) for n in ("unexp_b", "unexp_r")]
        hi = rows["RING_BASE_HI"][0]
        assert (hi[2], hi[3]) == ((cfg.addr_bits - 32, "rw") if cfg.addr_bits > 32 else (1, "r"))
        assert rows["RING_BASE_LO"][0][1:4] == (4, 28, "rw")  # 16-byte aligned ring base
        clamp = {r: rows[r][-1][-1] for r in ("RUNT_MIN", "MAX_BURST", "RING_LOG2")}
        assert clamp["RUNT_MIN"] == (1, cfg.runt_min_limit, 1)
        assert clamp["MAX_BURST"] == (cfg.beat_bytes, cfg.max_burst_limit, cfg.beat_bytes)
        assert clamp["RING_LOG2"][1] == params["MaxRingLog2"] == _c_defines(DEFS_H)["FDM_MAX_RING_LOG2"]
        assert len(top.get_child_by_name("CH").array_dimensions) == 1
        assert top.get_child_by_name("CH").array_dimensions[0] == cfg.num_ch
    assert wb["TimePreBits"] == fdm_regs.FIELDS["main"]["TIME_PRE"][0][2]
    assert fdm_regs.FIELDS["main"]["CTRL"][-1][2] == params["WeightBits"]


def test_channel_page_fits_stride(tops):
    """R19: every channel register lies inside one stride, so pages never overlap, and the
    pages of the largest configuration fit the Wishbone address space."""
    params, _ = _localparams(PKG)
    for top in tops.values():
        glb, chan, regs = _pages(top)
        stride = chan.array_stride
        assert max(r.address_offset for r in regs) + REG_BYTES <= stride
        assert stride & (stride - 1) == 0, "stride is a power of two (page decode by address bits)"
        assert max(r.address_offset for r in glb) + REG_BYTES <= chan.raw_address_offset
        end = chan.raw_address_offset + stride * chan.array_dimensions[0]
        assert end <= 1 << params["WbAddrBits"], f"pages end at {end:#x}"
    _, text = _localparams(REGS_PKG)
    widths = re.findall(r"localparam logic \[(\d+):0\] Ch(?:Ctrl|Status|ErrIndex)\b", text)
    assert widths and all(1 << (int(w) + 1) == stride for w in widths)


@pytest.mark.parametrize("cfg", HEADERS)
def test_c_header_layout(tops, cfg, tmp_path):
    """The generated header compiles with the software header beside it, and its struct
    offsets and reset macros are the description's."""
    compiler = shutil.which("cc") or shutil.which("gcc")
    assert compiler, "no C compiler for the header check"
    header, prefix = HEADERS[cfg]
    glb, chan, regs = _pages(tops[cfg])
    checks = [f"offsetof({prefix}_t, {r.inst_name}) == {r.address_offset}" for r in glb]
    for i in range(chan.array_dimensions[0]):
        checks += [f"offsetof({prefix}_t, CH[{i}].{r.inst_name}) == "
                   f"{chan.raw_address_offset + chan.array_stride * i + r.address_offset}" for r in regs]
    for reg in glb + regs:
        scope = "CHX__" if reg.parent is chan else ""
        for f in reg.fields():
            macro = f"{prefix.upper()}__{scope}{reg.inst_name}__{f.inst_name.upper()}"
            checks.append(f"{macro}_reset == {f.get_property('reset') or 0}u")
            checks.append(f"{macro}_bp == {f.lsb}")
    src = tmp_path / "layout.c"
    src.write_text("#include <stddef.h>\n#include \"fdm_defs.h\"\n"
                   f"#include \"{header}\"\n"
                   + "".join(f"_Static_assert({c}, \"{c}\");\n" for c in checks)
                   + "int main(void) { return 0; }\n")
    run = subprocess.run([compiler, "-std=c11", "-Wall", "-Werror", "-I", str(ROOT / "include"),
                          "-c", str(src), "-o", str(tmp_path / "layout.o")],
                         capture_output=True, text=True)
    assert run.returncode == 0, run.stderr[-3000:]
