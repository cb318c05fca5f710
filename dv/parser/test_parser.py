"""Parser and header cache unit tests."""

from dv.common.harness import run_unit
from dv.parser.parse_program import RES_PARSE_STATE, RES_PARSE_TRANS, standard_program


def test_parser():
    """Every cocotb test of parser_tb in one simulation of tb_parser."""
    run_unit(
        toplevel="tb_parser",
        sources=["rtl/common/common.f", "rtl/parser/parser.f", "dv/parser/tb_parser.sv"],
        test_module="dv.parser.parser_tb",
        build_dir="parser",
    )


def test_parser_window_and_selection():
    """Window length and record selection on the ingress build."""
    run_unit(
        toplevel="tb_parser",
        sources=["rtl/common/common.f", "rtl/parser/parser.f", "dv/parser/tb_parser.sv"],
        test_module="dv.parser.parser_egress_tb",
        build_dir="parser_select",
        testcase=["window_length_limit", "record_selection"],
    )


def test_parser_egress():
    """Every parser test, and the egress ones, on the egress build."""
    run_unit(
        toplevel="tb_parser",
        sources=["rtl/common/common.f", "rtl/parser/parser.f", "dv/parser/tb_parser.sv"],
        test_module=["dv.parser.parser_tb", "dv.parser.parser_egress_tb"],
        build_dir="parser_egress",
        parameters={"EGRESS": 1},
    )


def test_program_image():
    """The configuration image lines of a program decode back to its rows."""
    program = standard_program()
    records = []
    for line in program.image_lines(module=5, bank=1):
        line = line.split("#", 1)[0].split()
        if not line:
            continue
        if line[0] == "S":
            header = int(line[1], 16)
            records.append({"header": header, "words": []})
        else:
            records[-1]["words"].append(int(line[1], 16))
            assert (len(line) == 3) == (len(records[-1]["words"]) == header & 0x1F)
    rows = {}
    for record in records:
        header = record["header"]
        assert header >> 60 == 1 and (header >> 39) & 0x3F == 5 and (header >> 38) & 1 == 1
        row = sum(word << (64 * index) for index, word in enumerate(record["words"]))
        rows[((header >> 52) & 0xFF, (header >> 16) & 0xFFFF)] = row
    assert [rows[(RES_PARSE_STATE, i)] for i in range(16)] == program.state_rows()
    assert [rows[(RES_PARSE_TRANS, i)] for i in range(32)] == program.transition_rows()
    assert len(records) == 48
