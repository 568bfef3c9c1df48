"""The blocks whose mutant tables draw.py and run.py serve."""

# unit name, file prefixes, class; the row's test by file prefix, the first match winning
BLOCKS = {
    "prach": {
        "name": "prach",
        "table": "dv/mutants/mutants.tsv",
        "waivers": "dv/mutants/waivers.txt",
        "seed": "yakima-prach-mutants",
        "top": "ykp_top",
        "files": "rtl/ykp.f",
        "units": [
            ("host", ["ykp_host", "ykp_regs", "ykp_desc_fetch", "ykp_cell_ctrl"], "control"),
            ("sched", ["ykp_sched"], "control"),
            ("rpt", ["ykp_rpt"], "control"),
            ("smem", ["ykp_smem"], "control"),
            ("fe", ["ykp_fe", "ykp_nco", "ykp_decim"], "data"),
            ("fft", ["ykp_fft"], "data"),
            ("rootgen", ["ykp_rootgen"], "data"),
            ("corr", ["ykp_corr", "ykp_ifft2", "ykp_pdp"], "data"),
            ("det", ["ykp_det"], "data"),
        ],
        "tests": [
            ("ykp_regs", "top_regs"),
            ("ykp_decim", "unit_decim"),
            ("ykp_fft_", "unit_fft_core"),
            ("ykp_ifft2", "unit_ifft2"),
            ("ykp_rootgen", "unit_rootgen"),
        ],
        "default_test": "top_long_one_root",
    },
    "ul": {
        "name": "ul",
        "table": "dv/ul/mutants/mutants.tsv",
        "waivers": "dv/ul/mutants/waivers.txt",
        "seed": "yakima-ul-mutants",
        "top": "ykp_ul_top",
        "files": "rtl/ykp_ul.f",
        "units": [
            ("host", ["ykp_ul_host"], "control"),
            ("sched", ["ykp_ul_sched"], "control"),
            ("rd", ["ykp_ul_rd"], "control"),
            ("wr", ["ykp_ul_wr"], "control"),
            ("ref", ["ykp_ul_ref"], "data"),
            ("chest", ["ykp_ul_chest"], "data"),
            ("mmse", ["ykp_ul_mmse"], "data"),
            ("eq", ["ykp_ul_eq"], "data"),
        ],
        "tests": [
            ("ykp_ul_host_regs", "ul_regs"),
            ("ykp_ul_host", "ul_invalid"),
            ("ykp_ul_sched", "ul_two_cells"),
            ("ykp_ul_rd", "unit_ul_rd"),
            ("ykp_ul_wr", "ul_err_record"),
            ("ykp_ul_ref", "unit_ul_ref"),
            ("ykp_ul_chest", "unit_ul_chest"),
            ("ykp_ul_mmse", "unit_ul_mmse"),
            ("ykp_ul_eq", "unit_ul_eq"),
        ],
        "default_test": "ul_layers2",
    },
}


def block_from_args(args):
    """The block named by a leading --block NAME (the preamble detector without one) and the other words."""
    if args[:1] == ["--block"]:
        return BLOCKS[args[1]], args[2:]
    return BLOCKS["prach"], args
