"""sw/mns_regs.h against the register model of doc/registers.rst."""

import re
import shutil
import subprocess
from pathlib import Path

import pytest

from dv.cfg import cfg_model as m

HEADER = Path(__file__).resolve().parents[2] / "sw" / "mns_regs.h"


def header_values() -> dict[str, int]:
    values = {}
    for name, value in re.findall(r"#define\s+(MNS_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u\b", HEADER.read_text()):
        values[name] = int(value, 0)
    return values


def test_offsets_match_model():
    values = header_values()
    for name, offset, _, _, _ in m.REGISTERS:
        assert values[f"MNS_{name}"] == offset, f"MNS_{name}"
    print(f"{len(m.REGISTERS)} register offsets match")
    assert values["MNS_ID_VALUE"] == m.ID_VALUE
    assert values["MNS_VERSION_VALUE"] == m.VERSION_VALUE
    assert values["MNS_COUNTER_BASE"] == m.counter_address(0, 0)
    assert values["MNS_COUNTER_MODULE_STRIDE"] == m.counter_address(1, 0) - m.counter_address(0, 0)
    assert values["MNS_COUNTER_INDEX_STRIDE"] == m.counter_address(0, 1) - m.counter_address(0, 0)
    assert values["MNS_COUNTER_HIGH"] == m.counter_address(0, 0, high=True) - m.counter_address(0, 0)
    assert values["MNS_N_COUNTERS"] == m.N_COUNTERS
    assert values["MNS_CTR_EGRESS_RELOADING"] == m.egress_drop_index(3)
    assert values["MNS_N_MODULES"] == m.N_MODULES


def test_fields_match_model():
    values = header_values()
    irq = {"COMMIT_DONE": m.IRQ_COMMIT_DONE, "ECC_DOUBLE": m.IRQ_ECC_DOUBLE, "ECC_CORRECTED": m.IRQ_ECC_CORRECTED,
           "MGMT_ERROR": m.IRQ_MGMT_ERROR, "SYNC": m.IRQ_SYNC, "SCRUB_PASS": m.IRQ_SCRUB_PASS,
           "ALL": m.IRQ_ALL}
    for name, bit in irq.items():
        assert values[f"MNS_IRQ_{name}"] == bit, name
    assert values["MNS_STATUS_INIT_DONE"] == m.STATUS_INIT_DONE
    assert values["MNS_STATUS_BUSY"] == m.STATUS_BUSY
    assert values["MNS_CONTROL_MGMT_PAUSE"] == m.CONTROL_MGMT_PAUSE
    word = m.ecc_log_word(ram=0xAB, row=0x1234, module=0x2A, module_valid=1)
    assert (word & values["MNS_ECC_LOG_ROW_MASK"]) >> values["MNS_ECC_LOG_ROW_SHIFT"] == 0x1234
    assert (word & values["MNS_ECC_LOG_RAM_MASK"]) >> values["MNS_ECC_LOG_RAM_SHIFT"] == 0xAB
    assert (word & values["MNS_ECC_LOG_MODULE_MASK"]) >> values["MNS_ECC_LOG_MODULE_SHIFT"] == 0x2A
    assert word & values["MNS_ECC_LOG_MODULE_VALID"] and word & values["MNS_ECC_LOG_VALID"]
    inj = m.Injection(armed=True, res=0x27, stage=5, single=True, double=True).word()
    assert (inj & values["MNS_ERR_INJECT_RES_MASK"]) >> values["MNS_ERR_INJECT_RES_SHIFT"] == 0x27
    assert (inj & values["MNS_ERR_INJECT_STAGE_MASK"]) >> values["MNS_ERR_INJECT_STAGE_SHIFT"] == 5
    mask = values["MNS_ERR_INJECT_SINGLE"] | values["MNS_ERR_INJECT_DOUBLE"] | values["MNS_ERR_INJECT_ARM"]
    assert inj & mask == mask
    egress = m.Injection(egress=True).word()
    assert egress == values["MNS_ERR_INJECT_EGRESS"]
    assert values["MNS_BANK_HOLD_LIMIT_MASK"] == dict((r[0], r[4]) for r in m.REGISTERS)["BANK_HOLD_LIMIT"]
    causes = {"BAD_OPCODE": m.ERR_BAD_OPCODE, "RESERVED_BITS": m.ERR_RESERVED_BITS,
              "BAD_MODULE": m.ERR_BAD_MODULE, "BAD_RESOURCE": m.ERR_BAD_RESOURCE,
              "BAD_LENGTH": m.ERR_BAD_LENGTH, "BAD_INDEX": m.ERR_BAD_INDEX, "EARLY_LAST": m.ERR_EARLY_LAST,
              "MISSING_LAST": m.ERR_MISSING_LAST, "START_IN_RECORD": m.ERR_START_IN_RECORD,
              "MISSING_START": m.ERR_MISSING_START, "EGRESS_STAGE": m.ERR_EGRESS_STAGE,
              "BANK_BUSY": m.ERR_BANK_BUSY}
    for name, code in causes.items():
        assert values[f"MNS_MGMT_{name}"] == code, name


def test_scrub_fields_match_model():
    values = header_values()
    assert values["MNS_SCRUB_CORRECTED_BASE"] == m.REG_SCRUB_CORRECTED
    assert values["MNS_SCRUB_UNCORRECTABLE_BASE"] == m.REG_SCRUB_UNCORRECTABLE
    assert values["MNS_SCRUB_N_CLASSES"] == m.N_SCRUB_CLASSES
    assert values["MNS_SCRUB_INTERVAL_MIN"] == m.SCRUB_INTERVAL_MIN
    assert values["MNS_SCRUB_STATUS_ACTIVE"] == m.SCRUB_STATUS_ACTIVE
    assert values["MNS_SCRUB_STATUS_OWNER"] == m.SCRUB_STATUS_OWNER
    classes = {"VLAN_MAP": m.SCRUB_VLAN_MAP, "PARSER_PROGRAM": m.SCRUB_PARSER, "DEPARSER_PROGRAM": m.SCRUB_DEPARSER,
               "KEY_EXTRACT": m.SCRUB_KEY_EXTRACT, "KEY_MASK": m.SCRUB_KEY_MASK, "SEGMENT": m.SCRUB_SEGMENT,
               "VLIW": m.SCRUB_VLIW, "EXACT_BUCKET": m.SCRUB_BUCKET, "ACTION": m.SCRUB_ACTION,
               "STATEFUL": m.SCRUB_STATEFUL}
    for name, code in classes.items():
        assert values[f"MNS_SCRUB_{name}"] == code, name
    word = m.scrub_last_word(ram_class=9, stage=5, row=0x8123, module=0x21, double=True)
    assert (word & values["MNS_SCRUB_LAST_ROW_MASK"]) >> values["MNS_SCRUB_LAST_ROW_SHIFT"] == 0x8123
    assert (word & values["MNS_SCRUB_LAST_CLASS_MASK"]) >> values["MNS_SCRUB_LAST_CLASS_SHIFT"] == 9
    assert (word & values["MNS_SCRUB_LAST_STAGE_MASK"]) >> values["MNS_SCRUB_LAST_STAGE_SHIFT"] == 5
    assert (word & values["MNS_SCRUB_LAST_MODULE_MASK"]) >> values["MNS_SCRUB_LAST_MODULE_SHIFT"] == 0x21
    assert word & values["MNS_SCRUB_LAST_DOUBLE"] and word & values["MNS_SCRUB_LAST_VALID"]
    select = values["MNS_SCRUB_SELECT_CLASS_MASK"] | values["MNS_SCRUB_SELECT_STAGE_MASK"]
    assert select == m.SCRUB_SELECT_RESET
    select = values["MNS_SCRUB_EGRESS_SELECT_CLASS_MASK"] | values["MNS_SCRUB_EGRESS_SELECT_STAGE_MASK"]
    assert select == m.SCRUB_EGRESS_SELECT_RESET
    assert values["MNS_SCRUB_EGRESS_CORRECTED_BASE"] == m.REG_SCRUB_EGRESS_CORRECTED
    assert values["MNS_SCRUB_EGRESS_UNCORRECTABLE_BASE"] == m.REG_SCRUB_EGRESS_UNCORRECTABLE
    assert values["MNS_SCRUB_STATUS_EGRESS"] == m.SCRUB_STATUS_EGRESS
    word = m.scrub_last_word(ram_class=9, stage=3, row=0x2001, module=4, double=False, egress=True)
    assert word & values["MNS_SCRUB_LAST_EGRESS"] and not word & values["MNS_SCRUB_LAST_DOUBLE"]
    print("scrubber offsets and fields match")


def test_header_compiles(tmp_path):
    compiler = shutil.which("cc") or shutil.which("gcc")
    if compiler is None:
        pytest.fail("no C compiler to check sw/mns_regs.h")
    source = tmp_path / "check.c"
    source.write_text(
        '#include "mns_regs.h"\n'
        "_Static_assert(MNS_COUNTER(32, MNS_CTR_DROP(17)) == 0x30A0u, \"last ingress counter\");\n"
        "_Static_assert(MNS_COUNTER(32, MNS_CTR_EGRESS_RELOADING) == 0x30A8u, \"egress reloading\");\n"
        "_Static_assert(MNS_COUNTER(32, MNS_CTR_EGRESS_DROP(16)) + 7u == 0x30D7u, \"end of the map\");\n"
        "int main(void) { return 0; }\n"
    )
    subprocess.run([compiler, "-std=c11", "-Wall", "-Werror", "-I", str(HEADER.parent), "-c", str(source),
                    "-o", str(tmp_path / "check.o")], check=True)
    print("sw/mns_regs.h compiles")
