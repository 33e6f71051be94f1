#!/usr/bin/env python3
# ============================================================================
# stk_gate_tb.py
# Writes the gate-level reset testbench of a unit
# ============================================================================

import argparse
import os
import re
import subprocess
import sys
import tempfile

RESET_CYCLES = 5
IDLE_CYCLES = 20
RANDOM_CYCLES = 500

# ---- Expected values after reset -------------------------------------------
# Values the unit must show while every input is held at zero after reset,
# because reset clears every queue, buffer state and register (interface
# specification, section 11). A name with a field takes the field of the
# port's type.
# Every output is also checked to be known in every cycle after reset, except
# that a data output named under "when" is checked only while its qualifier
# is high, because the unit holds it in data registers without reset.
# An unpacked array named under "each" is checked element by element while
# the element's own bit of its qualifier is high. The qualifier is given with
# the number of its unpacked rows, because the netlist flattens every unpacked
# array with element 0 at the top and a packed vector keeps bit 0 at the bottom.
# A field named under "field" is checked only while its own qualifier is high
# as well, because it carries no meaning otherwise.
# A unit without control state may have no reset port ("reset_port" False),
# and its reset values are then those its data registers load from the zero
# inputs while the testbench holds reset.
# Reset values are checked from the cycle named by "settle" on, for a unit
# whose outputs follow its inputs through a pipeline that reset clears.
# A unit with a "stimulus" entry keeps the input rules of that set (STIMULUS
# below) in the random phase. Such a unit reads list or owner storage without
# reset, which its interface never lets it read before writing, and wholly
# random inputs would read it unwritten. The rules of stk_port_release model
# its whole read environment, because reads must also finish for its later
# outputs to be checked.
# An internal FIFO that no port shows is counted in the testbench under
# "fifo", as the push input seen after a delay, the pop input and the depth,
# so that a qualifier can leave out the pops of an empty FIFO that random
# inputs make and the unit never sees in use.

# Reference timing set (interface specification, section 12.3)
TIMING_REFERENCE = {
    "t_rcd_rd": 20,
    "t_rcd_wr": 14,
    "t_rp": 20,
    "t_ras": 45,
    "t_rc": 65,
    "t_rrd_s": 6,
    "t_rrd_l": 9,
    "t_faw": 22,
    "t_ccd_s": 2,
    "t_ccd_l": 4,
    "t_rd2wr": 16,
    "t_wr2rd_s": 14,
    "t_wr2rd_l": 21,
    "t_rd2pre": 6,
    "t_wr2pre": 32,
    "t_rrefd": 12,
    "t_rfc_ab": 504,
    "t_rfc_pb": 230,
    "t_refi": 5616,
    "t_xp": 11,
    "t_cke": 8,
    "t_xs": 519,
    "t_ckesr": 11,
    "t_mod": 22,
}


def timing_reference(port):
    return {f"{port}.{field}": value for field, value in TIMING_REFERENCE.items()}


# A value given as Each(v) is repeated in every one of the eight tenant
# elements of a packed per-tenant field.
class Each:
    def __init__(self, value):
        self.value = value


TENANTS = 8

UNITS = {
    "stk_power": {
        "types": {"cmd_o": "stk_pkg::stk_row_cmd_t"},
        "reset": {
            "hold_o": 0,
            "flush_o": 0,
            "self_refresh_o": 0,
            "cmd_o.valid": 0,
            "state_o": 0,
        },
    },
    "stk_init": {
        "types": {"cmd_o": "stk_pkg::stk_row_cmd_t"},
        "reset": {
            "phy_init_req_o": 0,
            "cmd_o.valid": 0,
            "busy_o": 0,
            "done_o": 0,
            "fail_o": 0,
        },
    },
    "stk_ref": {
        "types": {"ref_req_o": "stk_pkg::stk_ref_req_t"},
        "reset": {
            "ref_req_o.valid": 0,
            "owed_o": 0,
            "overrun_o": 0,
        },
    },
    "stk_ecc_enc": {
        "reset": {
            "valid_o": 0,
        },
        "when": {
            "word_o": "valid_o",
            "tag_o": "valid_o",
        },
    },
    "stk_elog": {
        "reset": {
            "count_o": 0,
            "drops_o": 0,
            "overflow_o": 0,
        },
        "when": {
            "head_o": "|count_o",
        },
    },
    "stk_scrub": {
        "reset": {
            "scrub_valid_o": 0,
            "pass_pulse_o": 0,
            "elog_count_o": 0,
            "elog_drops_o": 0,
            "elog_overflow_o": 0,
        },
        "when": {
            "elog_head_o": "|elog_count_o",
        },
    },
    "stk_amap": {
        "reset": {
            "valid_o": 0,
        },
        "when": {
            "phys_o": "valid_o",
            "in_window_o": "valid_o",
            "side_o": "valid_o",
        },
    },
    "stk_xbar": {
        "reset": {
            "take_o": 0,
            "port_rsp_valid_o": 0,
        },
        "when": {
            "take_port_o": "|take_o",
            "port_rsp_o": "|port_rsp_valid_o",
        },
    },
    # The bandwidth event register resets as a whole
    "stk_core_wsel": {
        "reset": {
            "bw_evt_o": 0,
        },
    },
    # Laid out without its units and decoder, whose outputs become inputs held
    # at zero instead of at their own reset values. idle_o and mrs_ready_o
    # follow those inputs, so they are only checked to be known here, and the
    # outputs that were wires between removed units are not ports. The read
    # word has no reset and is loaded only on read-valid, so it is checked for
    # a due line that is not missing (bit 1 of the decoder tag).
    "stk_chan_rest": {
        "types": {
            "phy_cmd_o": "stk_pkg::stk_phy_cmd_t",
            "phy_wdata_o": "stk_pkg::stk_phy_wdata_t",
            "ecc_evt_o": "stk_pkg::stk_ecc_evt_t",
            "u_chan_u_bank_row_cmd_i": "stk_pkg::stk_row_cmd_t",
            "u_chan_u_rmw_alloc_i": "stk_pkg::stk_wbuf_alloc_t",
            "u_chan_u_rmw_fill_i": "stk_pkg::stk_rmw_fill_t",
        },
        "reset": {
            "timing_pending_o": 0,
            "power_state_o": 0,
            "ecc_evt_o.valid": 0,
            "phy_missing_o": 0,
            "phy_spurious_o": 0,
            "phy_cmd_o.row.valid": 0,
            "phy_cmd_o.col.valid": 0,
            "phy_wdata_o.valid": 0,
            "u_chan_u_bank_commit_req_i": 0,
            "u_chan_u_bank_row_cmd_i.valid": 0,
            "u_chan_u_rmw_alloc_i.valid": 0,
            "u_chan_u_rmw_fill_i.valid": 0,
            "u_chan_u_rsp_push_valid_i": 0,
            "u_chan_u_rd_u_dec_valid_i": 0,
        },
        "when": {
            "u_chan_u_rd_u_dec_word_i": "u_chan_u_rd_u_dec_valid_i && !u_chan_u_rd_u_dec_tag_i[1]",
        },
    },
    "stk_chan_rsp": {
        "reset": {
            "avail_o": 0,
            "rsp_valid_o": 0,
            "credit_return_o": 0,
            "empty_o": 1,
        },
        "when": {
            "rsp_o": "rsp_valid_o",
        },
    },
    # The hit is the head of a FIFO without reset and has a meaning only when
    # a read tag is popped with a hit held. Each RD is pushed at the end of
    # the cycle after it (datapath datasheet, section 3.3).
    "stk_poison_rec": {
        "fifo": {
            "hits_held": ("rd_issue_i", 1, "rd_return_i", 64),
        },
        "reset": {
            "overflow_o": 0,
            "count_o": 0,
        },
        "when": {
            "rd_hit_o": "rd_return_i && hits_held != 0",
        },
    },
    # The buffers have no reset, so the random phase issues a write only for
    # a line that was enqueued and an RMW only for a filled slot.
    "stk_rmw": {
        "stimulus": "write_buffer",
        "types": {
            "alloc_i": "stk_pkg::stk_wbuf_alloc_t",
            "fill_i": "stk_pkg::stk_rmw_fill_t",
            "wr_issue_i": "stk_pkg::stk_wr_issue_t",
            "rmw_done_o": "stk_pkg::stk_rmw_done_t",
            "wbuf_free_o": "stk_pkg::stk_entry_evt_t",
            "rmw_free_o": "stk_pkg::stk_rmw_evt_t",
            "phy_wdata_o": "stk_pkg::stk_phy_wdata_t",
        },
        "reset": {
            "rmw_done_o.valid": 0,
            "wr_poison_o": 0,
            "wbuf_free_o.valid": 0,
            "rmw_free_o.valid": 0,
            "phy_wdata_o.valid": 0,
            "idle_o": 1,
        },
        "when": {
            "rmw_done_o": "rmw_done_o.valid",
            "wbuf_free_o": "wbuf_free_o.valid",
            "rmw_free_o": "rmw_free_o.valid",
            "phy_wdata_o": "phy_wdata_o.valid",
        },
    },
    "stk_qos": {
        "reset": {
            "grant_o": 0,
            "scrub_grant_o": 0,
            "charge_o": 0,
            "enq_valid_o": 0,
        },
    },

    # ---- Bank timers and scheduler ------------------------------------------
    "stk_bank": {
        "types": {"timing_o": "stk_pkg::stk_timing_t"},
        "reset": {
            "commit_pending_o": 0,
            "hold_o": 0,
            **timing_reference("timing_o"),
        },
    },
    # Laid out at queue_depth 16, so the whole queue is free after reset.
    "stk_sched": {
        "types": {
            "row_cmd_o": "stk_pkg::stk_row_cmd_t",
            "col_cmd_o": "stk_pkg::stk_col_cmd_t",
            "wr_issue_o": "stk_pkg::stk_wr_issue_t",
        },
        "reset": {
            "row_cmd_o.valid": 0,
            "col_cmd_o.valid": 0,
            "wr_issue_o.valid": 0,
            "rd_return_valid_o": 0,
            "idle_o": 1,
            "busy_o": 0,
            "bank_pending_o": 0,
            "tenant_count_o": 0,
            "free_count_o": 16,
        },
        "when": {
            "row_cmd_o": "row_cmd_o.valid",
            "col_cmd_o": "col_cmd_o.valid",
            "wr_issue_o": "wr_issue_o.valid",
            "rd_return_tag_o": "rd_return_valid_o",
        },
        "field": {
            "wr_issue_o.rmw_slot": "wr_issue_o.rmw",
        },
    },

    # ---- Decoder stages -------------------------------------------------------
    # The stages other than the erasure bank hold no control state and have no
    # valid output, so only their outputs being known is checked. The all-zero
    # word is a codeword, so its syndrome is zero.
    "stk_ecc_syndrome": {
        "reset": {
            "syndrome_o": 0,
            "zero_o": 1,
        },
    },
    "stk_ecc_erasure": {
        "reset": {
            "busy_o": 0,
            "full_o": 0,
            "active_o": 0,
        },
    },
    "stk_ecc_init": {},
    "stk_ecc_bm_stage": {},
    # A zero locator is zero at every lane, so every lane is a root, and the
    # length is (8 + f - k) / 2 = 4 at f = 0 and k = 0 (ECC datasheet,
    # sections 4.4 and 4.5).
    "stk_ecc_chien": {
        "reset": {
            "root_o": (1 << 72) - 1,
            "numerator_o": 0,
            "denominator_o": 0,
            "degree_o": 0,
            "length_o": 4,
            "length_ok_o": 1,
            "erasures_o": 0,
        },
    },
    # A nonzero syndrome with k < 0 fails a check, so the word is
    # uncorrectable and passes through unchanged (ECC datasheet, section 4.6).
    # status_o is given whole, ECC_UNCORRECTABLE (2) in its top two bits above
    # zero counts, because the field probe does not size an enum field. Reset
    # clears the status register to ECC_CLEAN, so the check starts a cycle on.
    "stk_ecc_correct": {
        "settle": 1,
        "reset": {
            "data_o": 0,
            "status_o": 2 << 9,
        },
    },
    # One lane of the correction stage holds only its data register, so it has
    # no reset port. A zero numerator gives a zero error value, so the zero
    # received symbol is registered unchanged while reset holds the inputs at
    # zero (ECC datasheet, section 4.5).
    "stk_ecc_forney": {
        "reset_port": False,
        "reset": {
            "data_o": 0,
        },
    },

    # ---- Register groups ------------------------------------------------------
    # Reset values of the register tables (interface specification, section 12)
    "stk_regs_timing": {
        "types": {
            "timing_o": "stk_pkg::stk_timing_t",
            "chan_ctrl_o": "stk_pkg::stk_chan_ctrl_t",
        },
        "reset": {
            **timing_reference("timing_o"),
            "chan_ctrl_o.rl": 8,
            "chan_ctrl_o.wl": 6,
            "chan_ctrl_o.ref_mode": 0,
            "chan_ctrl_o.ref_postpone_max": 8,
            "chan_ctrl_o.ref_pullin_max": 8,
            "chan_ctrl_o.idle_close": 16,
        },
    },
    "stk_regs_map": {
        "types": {"map_cfg_o": "stk_pkg::stk_map_cfg_t"},
        "reset": {
            "map_cfg_o.col_sel": 0x3210,
            "map_cfg_o.channel_sel": 0x54,
            "map_cfg_o.bank_group_sel": 0x76,
            "map_cfg_o.bank_sel": 0x98,
            "map_cfg_o.xor_en": 0,
            "tenant_cfg_o": 0,
            "port_cfg_o": 0,
        },
    },
    "stk_regs_qos": {
        "types": {"qos_cfg_o": "stk_pkg::stk_qos_cfg_t"},
        "reset": {
            "qos_cfg_o.quantum": Each(0x1),
            "qos_cfg_o.token_rate": Each(0x400),
            "qos_cfg_o.token_depth": Each(0x100),
            "qos_cfg_o.work_conserving": Each(1),
            "qos_cfg_o.latency_class": Each(0),
            "qos_cfg_o.entry_cap": Each(64),
            "qos_cfg_o.rd_slot_cap": Each(128),
            "qos_cfg_o.wr_line_cap": Each(64),
            "qos_cfg_o.starve_cap": 0x400,
            "qos_cfg_o.lc_reserve": 0,
            "qos_cfg_o.sched.age_cap_lc": 0x40,
            "qos_cfg_o.sched.age_cap_rd": 0x200,
            "qos_cfg_o.sched.age_cap_wr": 0x400,
            "qos_cfg_o.sched.wr_high": 32,
            "qos_cfg_o.sched.wr_low": 8,
            "qos_cfg_o.sched.wr_min_batch": 8,
            "qos_cfg_o.sched.lc_wait": 32,
            "qos_cfg_o.sched.lc_pass_max": 4,
            "commit_ok_o": 1,
        },
    },
    "stk_regs_ecc": {
        "reset": {
            "over_limit_o": 0,
            "eight_lanes_o": 0,
            "mask_rdata_o": 0,
            "count_rdata_o": 0,
            "mask_o": 0,
            "load_o": 0,
            "pending_o": 0,
        },
    },
    "stk_regs_err": {
        "types": {
            "power_cfg_o": "stk_pkg::stk_power_cfg_t",
            "scrub_cfg_o": "stk_pkg::stk_scrub_cfg_t",
        },
        "reset": {
            "power_cfg_o.pd_enable": 0,
            "power_cfg_o.pd_idle": 0x40,
            "power_cfg_o.sr_enable": 0,
            "power_cfg_o.sr_idle": 0x10000,
            "power_cfg_o.sr_request": 0,
            "scrub_cfg_o.enable": 0,
            "scrub_cfg_o.interval": 0x1000,
            "scrub_cfg_o.row_first": 0,
            "scrub_cfg_o.row_last": 0x7FFF,
            "elog_pop_o": 0,
            "elog_drops_clear_o": 0,
            "record_complete_o": 0,
        },
    },
    # Every counter and histogram bin is zero after reset, whatever is read.
    "stk_regs_cnt": {
        "reset": {
            "rdata_o": 0,
        },
    },
    # Every count of the tenant bank is zero after reset, whatever bin is read.
    "stk_regs_cnt_tenant": {
        "reset": {
            "rd_lines_o": 0,
            "wr_lines_o": 0,
            "hist_o": 0,
        },
    },
    # Layout top of stk_regs_cnt without its banks, whose input pins are
    # outputs here (syn/stk_rest.tcl). Offset 0 is the ID register, outside
    # the counter pages, so nothing is hit and the read data is zero. No
    # CNT_CTRL write, bandwidth event or latency sample arrives, so every
    # bank is sent no snapshot, no clear and zero increments, and bin 0.
    "stk_regs_cnt_rest": {
        "reset": {
            "hit_o": 0,
            "read_only_o": 0,
            "rdata_o": 0,
            **{f"u_cnt_g_tenant_{tenant}__u_tenant_{pin}": 0
               for tenant in range(TENANTS)
               for pin in ("snapshot_i", "clear_i", "rd_inc_i", "wr_inc_i", "hist_inc_i", "bin_i")},
        },
    },
    # The map input is held at zero, so its selects are equal and the
    # conflict is set (interface specification, section 3.4). The check is
    # pipelined over two cycles that reset clear, the value of the reset map.
    "stk_regs_conflict": {
        "settle": 2,
        "reset": {
            "conflict_o": 1,
        },
    },

    # ---- Refresh-management unit ------------------------------------------------
    # Reset values of the register map (refresh-management datasheet, section
    # 7.2). PREADY rises in the second cycle after reset, so the values are
    # checked from that cycle on. PADDR is held at zero, which reads the ID
    # register into PRDATA in every idle cycle.
    "stk_rfm": {
        "settle": 1,
        "types": {"apb_rsp_o": "stk_pkg::stk_apb_rsp_t"},
        "reset": {
            "apb_rsp_o.pready": 1,
            "apb_rsp_o.pslverr": 0,
            "apb_rsp_o.prdata": 0x52464D01,
            "irq_o": 0,
            "req_o": 0,
            "hold_o": 0,
            "radius_o": 1,
            "window_log2_o": 13,
        },
    },
    "stk_rfm_regs": {
        "settle": 1,
        "types": {
            "apb_rsp_o": "stk_pkg::stk_apb_rsp_t",
            "regs_o": "stk_rfm_pkg::stk_rfm_regs_t",
        },
        "reset": {
            "apb_rsp_o.pready": 1,
            "apb_rsp_o.pslverr": 0,
            "apb_rsp_o.prdata": 0x52464D01,
            "irq_o": 0,
            "regs_o.enable": 1,
            "regs_o.raa_imt": 64,
            "regs_o.raa_mmt": 192,
            "regs_o.raa_ref_dec": 32,
            "regs_o.raa_rfm_dec": 64,
            "regs_o.threshold": 1024,
            "regs_o.slack": 64,
            "regs_o.threshold_slack": 1088,
            "regs_o.window_log2": 13,
            "radius_o": 1,
            "window_log2_o": 13,
            "snapshot_o": 0,
            "clear_o": 0,
            "drfm_limit_o": (1 << (32 * TENANTS)) - 1,
            "count_tenant_o": 0,
            "count_kind_o": 0,
        },
    },
    # Every count and snapshot is zero after reset, and no trigger passes a
    # limit without events.
    "stk_rfm_cnt": {
        "reset": {
            "limit_o": 0,
            "read_data_o": 0,
        },
    },

    # ---- Port submodules --------------------------------------------------------
    "stk_port_tq": {
        "reset": {
            "adm_valid_o": 0,
            "wr_present_o": 0,
            "wr_granted_o": 0,
            "empty_o": 1,
        },
        "when": {
            "wr_index_o": "wr_present_o",
        },
        "each": {
            "adm_req_o": ("adm_valid_o", 2),
        },
    },
    "stk_port_release": {
        "stimulus": "read_release",
        "types": {"lat_sample_o": "stk_pkg::stk_lat_sample_t"},
        "reset": {
            "alloc_conflict_o": 0,
            "rd_en_o": 0,
            "free_o": 0,
            "r_valid_o": 0,
            "lat_sample_o.valid": 0,
            "idle_o": 1,
        },
        "when": {
            "rd_slot_o": "rd_en_o",
            "free_slot_o": "free_o",
            "r_o": "r_valid_o",
            "lat_sample_o": "lat_sample_o.valid",
        },
    },
    "stk_port_txq": {
        "stimulus": "tracker_queue",
        "types": {
            "push_data_i": "stk_port_pkg::stk_port_cmd_t",
            "data_o": "stk_port_pkg::stk_port_cmd_t",
        },
        "reset": {
            "head_valid_o": 0,
            "valid_o": 0,
            "empty_o": 1,
        },
        "when": {
            "data_o": "valid_o",
        },
        "each": {
            "head_o": ("head_valid_o", 1),
        },
    },
    # ---- Whole host ports -------------------------------------------------------
    # Every input is zero after reset, so open_i is low and the port takes no
    # transfer and grants no credit (interface specification, sections 2.3,
    # 7.7 and 11). wdata_o holds the write-buffer line of the write presented
    # in the cycle before (AXI host port datasheet, section 2) and is checked
    # only then.
    "stk_port_axi": {
        "stimulus": "host_port",
        "types": {
            "axi_rsp_o": "stk_pkg::stk_axi_rsp_t",
            "adm_req_o": "stk_pkg::stk_chan_req_t",
            "rsp_i": "stk_pkg::stk_line_rsp_t",
            "tenant_cfg_i": "stk_pkg::stk_tenant_cfg_t",
            "lat_sample_o": "stk_pkg::stk_lat_sample_t",
        },
        "reset": {
            "axi_rsp_o.aw_ready": 0,
            "axi_rsp_o.w_ready": 0,
            "axi_rsp_o.b_valid": 0,
            "axi_rsp_o.ar_ready": 0,
            "axi_rsp_o.r_valid": 0,
            "adm_valid_o": 0,
            "lat_sample_o.valid": 0,
            "idle_o": 1,
        },
        "when": {
            "wdata_o": "write_presented",
            "lat_sample_o": "lat_sample_o.valid",
        },
        "field": {
            "axi_rsp_o.b": "axi_rsp_o.b_valid",
            "axi_rsp_o.r": "axi_rsp_o.r_valid",
        },
        "each": {
            "adm_req_o": ("adm_valid_o", 2),
        },
    },
    # Layout top of stk_port_axi without its address map, tenant queues, AR
    # tracker queue and read release, whose output pins are inputs here
    # (syn/stk_rest.tcl). With every input zero the port is closed, and the
    # idle pin of the release is low, so idle_o is low. The split is free and
    # takes a burst, and every tenant holds no response slot, so each has
    # room. The lookup and line pins come from data registers without reset,
    # and the tracker of a lookup is the write's own, so a read carries none.
    "stk_port_axi_rest": {
        "stimulus": "axi_port_rest",
        "types": {
            "axi_req_i": "stk_pkg::stk_axi_req_t",
            "axi_rsp_o": "stk_pkg::stk_axi_rsp_t",
            "lat_sample_o": "stk_pkg::stk_lat_sample_t",
            "rsp_i": "stk_pkg::stk_line_rsp_t",
            "u_port_u_map_u_amap_side_i": "stk_port_pkg::stk_port_side_t",
        },
        "reset": {
            "axi_rsp_o.aw_ready": 0,
            "axi_rsp_o.w_ready": 0,
            "axi_rsp_o.b_valid": 0,
            "axi_rsp_o.ar_ready": 0,
            "axi_rsp_o.r_valid": 0,
            "adm_valid_o": 0,
            "lat_sample_o.valid": 0,
            "idle_o": 0,
            "u_port_u_ar_queue_push_i": 0,
            "u_port_u_ar_queue_ready_i": (1 << TENANTS) - 1,
            "u_port_u_ar_queue_take_i": 1,
            "u_port_u_map_u_amap_valid_i": 0,
            "u_port_u_tq_push_i": 0,
            "u_port_u_tq_adm_grant_i": 0,
            "u_port_u_release_alloc_i": 0,
            "u_port_u_release_link_i": 0,
            "u_port_u_release_admit_i": 0,
            "u_port_u_release_arrive_a_i": 0,
            "u_port_u_release_arrive_b_i": 0,
            "u_port_u_release_arrived_i": 0,
            "u_port_u_release_decerr_i": 0,
            "u_port_u_release_r_ready_i": 0,
        },
        "when": {
            "wdata_o": "write_presented",
            "u_port_u_release_rd_resp_i": "read_presented",
            "u_port_u_release_rd_data_i": "read_presented",
            "lat_sample_o": "lat_sample_o.valid",
            "u_port_u_map_u_amap_line_i": "u_port_u_map_u_amap_valid_i",
            "u_port_u_map_u_amap_tenant_i": "u_port_u_map_u_amap_valid_i",
            "u_port_u_map_u_amap_side_i": "u_port_u_map_u_amap_valid_i",
            "u_port_u_tq_push_req_i": "u_port_u_tq_push_i",
            "u_port_u_tq_push_channel_i": "u_port_u_tq_push_i",
            "u_port_u_release_link_tracker_i": "u_port_u_release_link_i",
            "u_port_u_release_link_beats_i": "u_port_u_release_link_i",
            "u_port_u_release_link_last_i": "u_port_u_release_link_i",
        },
        "field": {
            "axi_rsp_o.b": "axi_rsp_o.b_valid",
            "axi_rsp_o.r": "axi_rsp_o.r_valid",
            "u_port_u_map_u_amap_side_i.tracker": "u_port_u_map_u_amap_side_i.write",
        },
    },
    "stk_port_nat": {
        "stimulus": "host_port",
        "types": {
            "nat_rsp_o": "stk_pkg::stk_nat_rsp_t",
            "adm_req_o": "stk_pkg::stk_chan_req_t",
            "rsp_i": "stk_pkg::stk_line_rsp_t",
            "tenant_cfg_i": "stk_pkg::stk_tenant_cfg_t",
            "lat_sample_o": "stk_pkg::stk_lat_sample_t",
        },
        "reset": {
            "nat_rsp_o.rd_credit": 0,
            "nat_rsp_o.wr_credit": 0,
            "nat_rsp_o.valid": 0,
            "adm_valid_o": 0,
            "lat_sample_o.valid": 0,
            "idle_o": 1,
        },
        "when": {
            "wdata_o": "write_presented",
            "lat_sample_o": "lat_sample_o.valid",
        },
        "field": {
            "nat_rsp_o.write": "nat_rsp_o.valid",
            "nat_rsp_o.tag": "nat_rsp_o.valid",
            "nat_rsp_o.status": "nat_rsp_o.valid",
            "nat_rsp_o.data": "nat_rsp_o.valid",
        },
        "each": {
            "adm_req_o": ("adm_valid_o", 2),
        },
    },
}


# ---- Input rules of the random phase ---------------------------------------------
# Each rule set returns its declarations, the statements that bend the random
# inputs of a cycle to the rules, and the statements that record the cycle once
# the outputs have settled. An input the rules refuse is cleared and counted.

# A tracker is pushed only while it is not queued, and the burst carries its
# own tracker, so the burst taken names the tracker it frees (AXI host port
# datasheet, section 6.4). The trackers are all the values of push_index_i,
# as at the laid-out N of 8.
def tracker_queue_rules(widths, ranges):
    trackers = 1 << widths["push_index_i"]
    pushed = expression("push_data_i.tracker", ranges)
    taken = expression("data_o.tracker", ranges)
    declarations = [f"  reg [{trackers - 1}:0] queued = '0;"]
    constrain = [
        f"    {pushed} = push_index_i;",
        "    if (push_i && queued[push_index_i]) begin",
        "      push_i = 1'b0;",
        "      refused = refused + 1;",
        "    end",
    ]
    observe = [
        f"    if (take_i && valid_o === 1'b1) queued[{taken}] = 1'b0;",
        "    if (push_i) queued[push_index_i] = 1'b1;",
    ]
    return declarations, constrain, observe


# A read is handled as its parent port handles it (AXI host port datasheet,
# sections 6.4 and 7). Its tracker is allocated only while one is free and
# its ID carries no read of another tenant. Bursts are split one at a time,
# each tenant's in acceptance order, into lines of the beats of an INCR or
# FIXED burst, and each line takes the lowest free response slot. A line is
# granted by one channel or refused once, a granted line lands once, and the
# slot state follows the response buffer. Burst lengths, sizes, IDs and
# tenants and the cycles of every event are random, and the AR and R ready
# rates are drawn anew every READ_PHASE cycles, so that the phase passes
# through light and saturated traffic. An AR or a line that the rules hold
# back is counted as refused. The admit slots arrive flattened with channel 0
# at the top.
READ_IDS = 4
READ_PHASE = 100
READ_RATES = {
    "link": 80,
    "grant": 40,
    "refuse": 4,
    "land": 60,
}


def random_pick(count, condition, target):
    return [
        "    env_count = 0;",
        f"    for (env_i = 0; env_i < {count}; env_i = env_i + 1) begin",
        f"      if ({condition}) begin",
        "        env_count = env_count + 1;",
        f"        if ($unsigned($random(seed)) % env_count == 0) {target} = env_i;",
        "      end",
        "    end",
    ]


def chance(rate):
    return f"($unsigned($random(seed)) % 100 < {rate})"


def read_release_rules(widths, ranges):
    trackers = 1 << widths["alloc_index_o"]
    slots = widths["arrived_i"]
    slot_width = widths["link_slot_i"]
    channels = widths["admit_i"]
    beats_width = widths["alloc_beats_i"]
    line_width = widths["link_beats_i"]
    id_width = widths["alloc_id_i"]
    tenant_width = widths["alloc_tenant_i"]
    if slots != 1 << slot_width or widths["decerr_i"] != slots:
        sys.exit("FAIL: gate: arrived_i and decerr_i do not hold one bit per slot")
    if widths["link_tracker_i"] != widths["alloc_index_o"]:
        sys.exit("FAIL: gate: link_tracker_i and alloc_index_o differ in width")
    if widths["admit_slot_i"] != channels * slot_width:
        sys.exit("FAIL: gate: admit_slot_i does not hold one slot per bit of admit_i")
    if (1 << (line_width - 1)) < 64:
        sys.exit("FAIL: gate: link_beats_i cannot hold the 64 beats of a line")
    grants = []
    for channel in range(channels):
        low = (channels - 1 - channel) * slot_width
        grants.append((f"admit_i[{channel}]", f"admit_slot_i[{low + slot_width - 1}:{low}]"))

    declarations = [
        f"  reg [{trackers - 1}:0] trk_live = '0;",
        f"  reg [{trackers - 1}:0] trk_waiting = '0;",
        f"  reg [{id_width - 1}:0] trk_id [0:{trackers - 1}];",
        f"  reg [{tenant_width - 1}:0] trk_tenant [0:{trackers - 1}];",
        f"  reg [{beats_width - 1}:0] trk_beats [0:{trackers - 1}];",
        f"  reg [{beats_width - 1}:0] trk_sent [0:{trackers - 1}];",
        f"  reg [{line_width - 1}:0] trk_line [0:{trackers - 1}];",
        f"  reg [{line_width - 1}:0] trk_first [0:{trackers - 1}];",
        f"  integer trk_order [0:{trackers - 1}];",
        "  integer accepted = 0;",
        "  reg split_busy = 1'b0;",
        "  reg split_first;",
        f"  reg [{widths['alloc_index_o'] - 1}:0] split_trk;",
        f"  reg [{beats_width - 1}:0] split_left;",
        f"  reg [{line_width - 1}:0] split_line;",
        f"  reg [{slots - 1}:0] slot_used = '0;",
        f"  reg [{slots - 1}:0] slot_pending = '0;",
        f"  reg [{slots - 1}:0] slot_granted = '0;",
        f"  reg [{slots - 1}:0] slot_arrived = '0;",
        f"  reg [{slots - 1}:0] slot_decerr = '0;",
        f"  reg [{slots - 1}:0] slot_claimed;",
        f"  reg [{widths['alloc_index_o'] - 1}:0] slot_owner [0:{slots - 1}];",
        f"  reg [{line_width - 1}:0] new_line;",
        f"  reg [{line_width - 1}:0] new_first;",
        "  reg env_held;",
        "  integer env_i;",
        "  integer env_j;",
        "  integer env_count;",
        "  integer env_pick;",
        "  integer env_size;",
        "  integer env_cycle = 0;",
        "  integer ar_rate;",
        "  integer ready_rate;",
    ]

    constrain = []
    add = constrain.extend

    # Traffic phase
    add([
        f"    if (env_cycle % {READ_PHASE} == 0) begin",
        "      ar_rate = 2 + $unsigned($random(seed)) % 30;",
        "      ready_rate = 30 + $unsigned($random(seed)) % 71;",
        "    end",
        "    env_cycle = env_cycle + 1;",
        f"    r_ready_i = {chance('ready_rate')};",
    ])

    # AR
    add([
        f"    alloc_id_i = $unsigned($random(seed)) % {READ_IDS};",
        "    env_pick = -1;",
        f"    for (env_i = 0; env_i < {trackers}; env_i = env_i + 1) begin",
        "      if (trk_live[env_i] && trk_id[env_i] == alloc_id_i) env_pick = env_i;",
        "    end",
        "    if (env_pick >= 0 && $unsigned($random(seed)) % 8 != 0) alloc_tenant_i = trk_tenant[env_pick];",
        "    env_held = env_pick >= 0 && alloc_tenant_i != trk_tenant[env_pick];",
        "    case ($unsigned($random(seed)) % 32)",
        "      0: begin",
        "        alloc_beats_i = 1 + $unsigned($random(seed)) % 64;",
        "        new_line = 1;",
        "        new_first = 1;",
        "      end",
        "      1, 2, 3: begin",
        "        alloc_beats_i = 1 + $unsigned($random(seed)) % 16;",
        "        new_line = 1;",
        "        new_first = 1;",
        "      end",
        "      default: begin",
        "        alloc_beats_i = 1 + $unsigned($random(seed)) % 8;",
        "        env_size = ($unsigned($random(seed)) % 4 == 0) ? $unsigned($random(seed)) % 7 :",
        "                   6 - $unsigned($random(seed)) % 4;",
        "        new_line = 64 >> env_size;",
        "        new_first = new_line - $unsigned($random(seed)) % new_line;",
        "      end",
        "    endcase",
        f"    alloc_i = {chance('ar_rate')};",
        "    if (alloc_i && (alloc_avail_o !== 1'b1 || env_held)) begin",
        "      alloc_i = 1'b0;",
        "      refused = refused + 1;",
        "    end",
    ])

    # Splitter, oldest waiting burst of a tenant
    add([
        "    if (!split_busy) begin",
        "      env_pick = -1;",
    ])
    add(["  " + line for line in random_pick(
        trackers, "trk_waiting[env_i] && oldest_of_tenant(env_i)", "env_pick")])
    add([
        "      if (env_pick >= 0) begin",
        "        split_busy = 1'b1;",
        "        split_first = 1'b1;",
        "        split_trk = env_pick;",
        "        split_left = trk_beats[env_pick];",
        "        split_line = trk_first[env_pick];",
        "        trk_waiting[env_pick] = 1'b0;",
        "      end",
        "    end",
        "    link_i = 1'b0;",
        "    if (split_busy) begin",
        "      env_pick = -1;",
        f"      for (env_i = {slots - 1}; env_i >= 0; env_i = env_i - 1) begin",
        "        if (!slot_used[env_i]) env_pick = env_i;",
        "      end",
        f"      link_i = {chance(READ_RATES['link'])};",
        "      if (link_i && env_pick < 0) begin",
        "        link_i = 1'b0;",
        "        refused = refused + 1;",
        "      end",
        "      if (link_i) begin",
        "        link_slot_i = env_pick;",
        "        link_tracker_i = split_trk;",
        "        link_first_i = split_first;",
        "        link_beats_i = (split_left < split_line) ? split_left : split_line;",
        "        link_last_i = (split_left == link_beats_i);",
        "      end",
        "    end",
    ])

    # Grants, refusals and landings
    add(["    slot_claimed = '0;"])
    for enable, slot in grants + [("arrive_b_i", "arrive_b_slot_i")]:
        rate = READ_RATES["refuse" if enable == "arrive_b_i" else "grant"]
        add(["    env_pick = -1;"])
        add(random_pick(slots, "slot_pending[env_i] && !slot_claimed[env_i]", "env_pick"))
        add([
            f"    {enable} = env_pick >= 0 && {chance(rate)};",
            f"    if ({enable}) begin",
            f"      {slot} = env_pick;",
            "      slot_claimed[env_pick] = 1'b1;",
            "    end",
        ])
    add(["    env_pick = -1;"])
    add(random_pick(slots, "slot_granted[env_i] && !slot_arrived[env_i]", "env_pick"))
    add([
        f"    arrive_a_i = env_pick >= 0 && {chance(READ_RATES['land'])};",
        "    if (arrive_a_i) arrive_a_slot_i = env_pick;",
        "    arrived_i = slot_arrived;",
        "    decerr_i = slot_decerr;",
    ])

    # Events of the cycle, once the outputs have settled
    observe = [
        "    if (alloc_i) begin",
        "      trk_live[alloc_index_o] = 1'b1;",
        "      trk_waiting[alloc_index_o] = 1'b1;",
        "      trk_id[alloc_index_o] = alloc_id_i;",
        "      trk_tenant[alloc_index_o] = alloc_tenant_i;",
        "      trk_beats[alloc_index_o] = alloc_beats_i;",
        "      trk_sent[alloc_index_o] = 0;",
        "      trk_line[alloc_index_o] = new_line;",
        "      trk_first[alloc_index_o] = new_first;",
        "      trk_order[alloc_index_o] = accepted;",
        "      accepted = accepted + 1;",
        "    end",
        "    if (link_i) begin",
        "      slot_used[link_slot_i] = 1'b1;",
        "      slot_pending[link_slot_i] = 1'b1;",
        "      slot_granted[link_slot_i] = 1'b0;",
        "      slot_arrived[link_slot_i] = 1'b0;",
        "      slot_decerr[link_slot_i] = 1'b0;",
        "      slot_owner[link_slot_i] = link_tracker_i;",
        "      split_left = split_left - link_beats_i;",
        "      split_line = trk_line[split_trk];",
        "      split_first = 1'b0;",
        "      if (link_last_i) split_busy = 1'b0;",
        "    end",
    ]
    for enable, slot in grants:
        observe += [
            f"    if ({enable}) begin",
            f"      slot_pending[{slot}] = 1'b0;",
            f"      slot_granted[{slot}] = 1'b1;",
            "    end",
        ]
    observe += [
        "    if (arrive_b_i) begin",
        "      slot_pending[arrive_b_slot_i] = 1'b0;",
        "      slot_arrived[arrive_b_slot_i] = 1'b1;",
        "      slot_decerr[arrive_b_slot_i] = 1'b1;",
        "    end",
        "    if (arrive_a_i) slot_arrived[arrive_a_slot_i] = 1'b1;",
        "    if (rd_en_o === 1'b1) begin",
        "      env_j = slot_owner[rd_slot_o];",
        "      trk_sent[env_j] = trk_sent[env_j] + 1;",
        "      if (trk_sent[env_j] == trk_beats[env_j]) trk_live[env_j] = 1'b0;",
        "    end",
        "    if (free_o === 1'b1) slot_used[free_slot_o] = 1'b0;",
    ]
    functions = [
        "  function automatic oldest_of_tenant(input integer tracker);",
        "    integer other;",
        "    begin",
        "      oldest_of_tenant = 1'b1;",
        f"      for (other = 0; other < {trackers}; other = other + 1) begin",
        "        if (trk_waiting[other] && trk_tenant[other] == trk_tenant[tracker] &&",
        "            trk_order[other] < trk_order[tracker]) oldest_of_tenant = 1'b0;",
        "      end",
        "    end",
        "  endfunction",
    ]
    return declarations + functions, constrain, observe


# A WR reads the write buffer no earlier than the cycle after the line of its
# enqueue is written, and the RMW buffer after the fill of its slot (datapath
# datasheet, sections 2.1 and 2.4). WL stays at its reset value of 6
# (interface specification, section 12). An entry or slot once written stays
# readable, because the check is only that no unknown line is read.
WRITE_LATENCY = 6


def write_buffer_rules(widths, ranges):
    entry_high, entry_low = ranges[("wr_issue_i", "entry")]
    slot_high, slot_low = ranges[("wr_issue_i", "rmw_slot")]
    entries = 1 << (entry_high - entry_low + 1)
    slots = 1 << (slot_high - slot_low + 1)
    issue = expression("wr_issue_i.valid", ranges)
    entry = expression("wr_issue_i.entry", ranges)
    rmw = expression("wr_issue_i.rmw", ranges)
    slot = expression("wr_issue_i.rmw_slot", ranges)
    declarations = [
        f"  reg [{entries - 1}:0] line_written = '0;",
        f"  reg [{slots - 1}:0] slot_filled = '0;",
    ]
    constrain = [
        f"    wl_i = {WRITE_LATENCY};",
        f"    if ({issue} && (!line_written[{entry}] || ({rmw} && !slot_filled[{slot}]))) begin",
        f"      {issue} = 1'b0;",
        "      refused = refused + 1;",
        "    end",
    ]
    observe = [
        f"    if ({expression('alloc_i.valid', ranges)}) line_written[{expression('alloc_i.entry', ranges)}] = 1'b1;",
        f"    if ({expression('fill_i.valid', ranges)}) slot_filled[{expression('fill_i.slot', ranges)}] = 1'b1;",
    ]
    return declarations, constrain, observe



# A host port is driven as admission and its channels drive it (AXI host port
# datasheet, sections 2 and 6). Each channel grants at most one presented
# head, and a read line returns once, after its grant, with OKAY, SLVERR or
# DECERR. Every tenant window is enabled and spans every line (a WIN_LOG2 of
# 34, interface specification, section 3.1), so requests reach the queues.
# The other inputs stay wholly random. A port presents at most one
# write head, and its write-buffer line is on wdata_o in the next cycle.
# adm_valid_o, adm_grant_i and adm_req_o arrive flattened, channel 0 at the
# top.
WINDOW_ALL = 34
HOST_PORT_RATES = {
    "grant": 50,
    "return": 40,
}


def host_port_rules(widths, ranges):
    heads = widths["adm_valid_o"]
    rows = heads // TENANTS
    element = widths["adm_req_o"] // heads
    slots = 1 << (ranges[("adm_req_o", "slot")][0] - ranges[("adm_req_o", "slot")][1] + 1)
    write_bit = ranges[("adm_req_o", "write")][1]
    slot_high, slot_low = ranges[("adm_req_o", "slot")]
    declarations = [
        "  reg write_presented = 1'b0;",
        "  reg write_shown;",
        f"  reg [{slots - 1}:0] slot_out = '0;",
        "  integer env_i;",
        "  integer env_count;",
        "  integer env_pick;",
    ]

    tenant_width = widths["tenant_cfg_i"] // TENANTS
    constrain = []
    for tenant in range(TENANTS):
        low = (TENANTS - 1 - tenant) * tenant_width
        for field, value in (("enable", 1), ("win_base", 0), ("win_log2", WINDOW_ALL)):
            high_bit, low_bit = ranges[("tenant_cfg_i", field)]
            constrain.append(f"    tenant_cfg_i[{low + high_bit}:{low + low_bit}] = {value};")
    constrain += ["    adm_grant_i = '0;"]
    for channel in range(rows):
        base = (rows - 1 - channel) * TENANTS
        constrain += ["    env_pick = -1;"]
        constrain += random_pick(TENANTS, f"adm_valid_o[{base} + env_i] === 1'b1", "env_pick")
        constrain += [f"    if (env_pick >= 0 && {chance(HOST_PORT_RATES['grant'])}) "
                      f"adm_grant_i[{base} + env_pick] = 1'b1;"]
    constrain += ["    env_pick = -1;"]
    constrain += random_pick(slots, "slot_out[env_i]", "env_pick")
    constrain += [
        f"    rsp_valid_i = env_pick >= 0 && {chance(HOST_PORT_RATES['return'])};",
        f"    if (rsp_valid_i) {expression('rsp_i.slot', ranges)} = env_pick;",
        f"    if ({expression('rsp_i.resp', ranges)} == 2'b01) {expression('rsp_i.resp', ranges)} = 2'b00;",
    ]

    observe = [
        "    write_shown = 1'b0;",
        f"    if (rsp_valid_i) slot_out[{expression('rsp_i.slot', ranges)}] = 1'b0;",
    ]
    for index in range(heads):
        bit = (rows - 1 - index // TENANTS) * TENANTS + index % TENANTS
        low = (heads - 1 - index) * element
        observe += [
            f"    if (adm_valid_o[{bit}] === 1'b1 && adm_req_o[{low + write_bit}] === 1'b1) write_shown = 1'b1;",
            f"    if (adm_grant_i[{bit}] && adm_req_o[{low + write_bit}] === 1'b0)",
            f"      slot_out[adm_req_o[{low + slot_high}:{low + slot_low}]] = 1'b1;",
        ]
    observe += ["    write_presented = write_shown;"]
    return declarations, constrain, observe


# The layout top of the AXI port keeps the write path, the write and response
# buffers and the write responses, and the pins of its removed units are
# driven as those units drive them. The address map returns every lookup two
# cycles later with its own side fields, and only its window result and
# location are random. The tenant queues present or grant a write only for a
# write-buffer line that has gone to the map, picked at random among them, and
# the read release
# reads only a response slot that a line has landed in and frees only a slot
# that a line was linked to. A write or read presented in one cycle shows its
# line on the buffer output in the next. The port is open in 15 of 16 cycles,
# and a write burst has one to four beats, three in four of them full, so
# that write lines complete within the phase. The other inputs stay wholly
# random.
def axi_port_rest_rules(widths, ranges):
    side_width = widths["u_port_u_map_u_amap_side_i"]
    slots = widths["u_port_u_release_arrived_i"]
    slot_width = widths["u_port_u_release_rd_slot_o"]
    lines = 1 << widths["u_port_u_tq_wr_index_o"]
    if slots != 1 << slot_width:
        sys.exit("FAIL: gate: arrived_i does not hold one bit per response slot")
    if widths["u_port_u_map_u_amap_side_o"] != side_width:
        sys.exit("FAIL: gate: the side fields of the map differ in width")
    side_write = expression("u_port_u_map_u_amap_side_i.write", ranges)
    side_index = expression("u_port_u_map_u_amap_side_i.index", ranges)
    rsp_slot_low = ranges[("rsp_i", "slot")][1]
    rsp_slot = f"rsp_i[{rsp_slot_low + slot_width - 1}:{rsp_slot_low}]"
    declarations = [
        f"  reg [{side_width - 1}:0] map_side [0:1];",
        "  reg [1:0] map_valid = '0;",
        f"  reg [{lines - 1}:0] line_filled = '0;",
        f"  reg [{slots - 1}:0] slot_landed = '0;",
        f"  reg [{slots - 1}:0] slot_linked = '0;",
        "  reg write_presented = 1'b0;",
        "  reg read_presented = 1'b0;",
        "  integer env_i;",
        "  integer env_count;",
        "  integer env_pick;",
    ]
    aw_len = expression("axi_req_i.aw.len", ranges)
    aw_size = expression("axi_req_i.aw.size", ranges)
    constrain = [
        "    open_i = $unsigned($random(seed)) % 16 != 0;",
        f"    {aw_len} = $unsigned($random(seed)) % 4;",
        f"    if ($unsigned($random(seed)) % 4 != 0) {aw_size} = 6;",
        "    u_port_u_map_u_amap_valid_o = map_valid[1];",
        "    u_port_u_map_u_amap_side_o = map_side[1];",
        "    u_port_u_tq_wr_granted_o = u_port_u_tq_wr_granted_o && u_port_u_tq_wr_present_o;",
        "    env_pick = -1;",
    ] + random_pick(lines, "line_filled[env_i]", "env_pick") + [
        "    if (u_port_u_tq_wr_present_o && env_pick >= 0) u_port_u_tq_wr_index_o = env_pick;",
        "    if (u_port_u_tq_wr_present_o && env_pick < 0) begin",
        "      u_port_u_tq_wr_present_o = 1'b0;",
        "      u_port_u_tq_wr_granted_o = 1'b0;",
        "      refused = refused + 1;",
        "    end",
        "    if (u_port_u_release_rd_en_o && !slot_landed[u_port_u_release_rd_slot_o]) begin",
        "      u_port_u_release_rd_en_o = 1'b0;",
        "      refused = refused + 1;",
        "    end",
        "    if (u_port_u_release_free_o && !slot_linked[u_port_u_release_free_slot_o]) begin",
        "      u_port_u_release_free_o = 1'b0;",
        "      refused = refused + 1;",
        "    end",
    ]
    observe = [
        "    map_valid[1] = map_valid[0];",
        "    map_side[1] = map_side[0];",
        "    map_valid[0] = u_port_u_map_u_amap_valid_i === 1'b1;",
        "    map_side[0] = u_port_u_map_u_amap_side_i;",
        f"    if (map_valid[0] && {side_write} === 1'b1) line_filled[{side_index}] = 1'b1;",
        f"    if (rsp_valid_i) slot_landed[{rsp_slot}] = 1'b1;",
        "    if (u_port_u_release_link_i === 1'b1) slot_linked[u_port_u_release_link_slot_i] = 1'b1;",
        "    write_presented = u_port_u_tq_wr_present_o;",
        "    read_presented = u_port_u_release_rd_en_o;",
    ]
    return declarations, constrain, observe


STIMULUS = {
    "write_buffer": {
        "fields": ["wr_issue_i.valid", "wr_issue_i.entry", "wr_issue_i.rmw", "wr_issue_i.rmw_slot",
                   "alloc_i.valid", "alloc_i.entry", "fill_i.valid", "fill_i.slot"],
        "rules": write_buffer_rules,
    },
    "tracker_queue": {
        "fields": ["push_data_i.tracker", "data_o.tracker"],
        "rules": tracker_queue_rules,
    },
    "read_release": {
        "fields": [],
        "rules": read_release_rules,
    },
    "host_port": {
        "fields": ["adm_req_o.write", "adm_req_o.slot", "rsp_i.slot", "rsp_i.resp",
                   "tenant_cfg_i.enable", "tenant_cfg_i.win_base", "tenant_cfg_i.win_log2"],
        "rules": host_port_rules,
    },
    "axi_port_rest": {
        "fields": ["u_port_u_map_u_amap_side_i.write", "u_port_u_map_u_amap_side_i.index", "rsp_i.slot",
                   "axi_req_i.aw.len", "axi_req_i.aw.size"],
        "rules": axi_port_rest_rules,
    },
}


# ---- Netlist ports -----------------------------------------------------------

def read_ports(netlist, top):
    text = open(netlist).read()
    match = re.search(r"^\s*module\s+\\?" + re.escape(top) + r"\s*\((.*?)^\s*endmodule", text, re.S | re.M)
    if not match:
        sys.exit(f"FAIL: gate: module {top} not found in {netlist}")
    ports = []
    declaration = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?\\?([\w$.\[\]]+)\s*;", re.M)
    for direction, msb, lsb, name in declaration.findall(match.group(1)):
        width = abs(int(msb) - int(lsb)) + 1 if msb else 1
        ports.append((direction, name, width))
    if not ports:
        sys.exit(f"FAIL: gate: no port declarations for {top} in {netlist}")
    return ports


# ---- Field positions ---------------------------------------------------------
# slang evaluates a probe module whose functions set one field of a type and
# return the lowest and highest bit set.

def field_ranges(fields, types, sources):
    if not fields:
        return {}
    lines = ["module stk_gate_probe;"]
    for index, (port, field) in enumerate(fields):
        type_name = types.get(port)
        if type_name is None:
            sys.exit(f"FAIL: gate: no type for port {port} of field {field}")
        lines += [
            f"  function automatic int bit_{index}(bit high);",
            f"    {type_name} value;",
            "    int found;",
            "    value = '0;",
            f"    value.{field} = type(value.{field})'('1);",
            "    found = -1;",
            "    for (int i = 0; i < $bits(value); i++) begin",
            "      if (value[i] && (high || found < 0)) found = i;",
            "    end",
            "    return found;",
            "  endfunction",
            f'  $info("field {index} %0d %0d", bit_{index}(1\'b0), bit_{index}(1\'b1));',
        ]
    lines.append("endmodule")
    with tempfile.NamedTemporaryFile("w", suffix=".sv", delete=False) as probe:
        probe.write("\n".join(lines) + "\n")
    result = subprocess.run(["slang", "-q", *sources, probe.name, "--top", "stk_gate_probe"],
                            capture_output=True, text=True)
    os.unlink(probe.name)
    output = result.stdout + result.stderr
    ranges = {}
    for index, low, high in re.findall(r"field (\d+) (-?\d+) (-?\d+)", output):
        if int(low) < 0:
            sys.exit(f"FAIL: gate: field {fields[int(index)]} not found")
        ranges[fields[int(index)]] = (int(high), int(low))
    if len(ranges) != len(fields):
        sys.exit("FAIL: gate: slang did not place every field\n" + output)
    return ranges


def expression(name, ranges):
    if "." not in name:
        return name
    port, field = name.split(".", 1)
    high, low = ranges[(port, field)]
    return f"{port}[{high}:{low}]"


# ---- Testbench -------------------------------------------------------------------

def write_testbench(top, ports, unit, ranges, seed):
    inputs = [(name, width) for direction, name, width in ports if direction == "input"]
    outputs = [(name, width) for direction, name, width in ports if direction == "output"]
    names = {name for _, name, _ in ports}
    required_ports = ("clk_i", "rst_ni") if unit.get("reset_port", True) else ("clk_i",)
    for required in required_ports:
        if required not in names:
            sys.exit(f"FAIL: gate: {top} has no port {required}")
    data_inputs = [(name, width) for name, width in inputs if name not in ("clk_i", "rst_ni")]

    expected = []
    for name, value in unit.get("reset", {}).items():
        if name.split(".")[0] not in {output for output, _ in outputs}:
            sys.exit(f"FAIL: gate: expected output {name} is not a port of {top}")
        if isinstance(value, Each):
            high, low = ranges[tuple(name.split(".", 1))]
            width = (high - low + 1) // TENANTS
            if width * TENANTS != high - low + 1:
                sys.exit(f"FAIL: gate: {name} does not hold {TENANTS} equal elements")
            value = sum(value.value << (width * index) for index in range(TENANTS))
        expected.append((name, expression(name, ranges), value))

    text = []
    add = text.append
    add("// Generated by dv/gate/stk_gate_tb.py")
    add("`timescale 1ns / 1ps")
    add("module stk_gate_tb;")
    add(f"  localparam int ResetCycles  = {RESET_CYCLES};")
    add(f"  localparam int IdleCycles   = {IDLE_CYCLES};")
    add(f"  localparam int RandomCycles = {RANDOM_CYCLES};")
    add(f"  localparam int SettleCycles = {unit.get('settle', 0)};")
    add("  reg clk_i = 1'b0;")
    add("  reg rst_ni = 1'b0;")
    for name, width in data_inputs:
        add(f"  reg [{width - 1}:0] {name} = '0;")
    for name, width in outputs:
        add(f"  wire [{width - 1}:0] {name};")
    add("  integer seed = " + str(seed) + ";")
    add("  integer cycle;")
    add("  integer errors = 0;")
    add("  integer unknown_bits = 0;")
    add("  integer refused = 0;")
    # Random cycles with each qualifier high, so that a qualified check that
    # never ran shows in the log
    qualifiers = [(name, expression(name, ranges)) for name in unit.get("when", {}).values()] + \
        [(name, f"|{name}") for name, _ in unit.get("each", {}).values()]
    qualifiers = list(dict.fromkeys(qualifiers))
    for index in range(len(qualifiers)):
        add(f"  integer active_{index} = 0;")
    stimulus = STIMULUS[unit["stimulus"]] if "stimulus" in unit else None
    if stimulus:
        declarations, constrain, observe = stimulus["rules"](dict(inputs + outputs), ranges)
        text.extend(declarations)
    add("")
    add(f"  {top} dut (")
    connections = [f"      .{name}({name})" for _, name, _ in ports]
    add(",\n".join(connections))
    add("  );")
    add("")
    add("  always #5 clk_i = ~clk_i;")
    add("")
    for name, (push, delay, pop, depth) in unit.get("fifo", {}).items():
        if push not in names or pop not in names:
            sys.exit(f"FAIL: gate: {push} or {pop} of FIFO {name} is not a port of {top}")
        add(f"  reg [{delay}:0] {name}_push = '0;")
        add(f"  integer {name} = 0;")
        add("  always @(posedge clk_i) begin")
        add(f"    {name}_push <= {{{name}_push[{delay - 1}:0], {push}}};")
        add(f"    if (!rst_ni) {name} <= 0;")
        add(f"    else {name} <= {name} + ({name}_push[{delay - 1}] && {name} < {depth})"
            f" - ({pop} && {name} != 0);")
        add("  end")
        add("")
    add("  task automatic randomize_inputs;")
    for name, width in data_inputs:
        words = ", ".join(["$random(seed)"] * ((width + 31) // 32))
        add(f"    {name} = {{{words}}};")
    add("  endtask")
    add("")
    add("  task automatic constrain_inputs;")
    if stimulus:
        text.extend(constrain)
    add("  endtask")
    add("")
    add("  task automatic observe;")
    if stimulus:
        text.extend(observe)
    add("  endtask")
    add("")
    add("  task automatic check(input integer idle);")
    for index, (_, text_expr) in enumerate(qualifiers):
        add(f"    if (cycle >= IdleCycles && ({text_expr}) === 1'b1) active_{index} = active_{index} + 1;")
    qualified = unit.get("when", {})
    for name in qualified:
        if name not in {output for output, _ in outputs}:
            sys.exit(f"FAIL: gate: qualified output {name} is not a port of {top}")
    each = unit.get("each", {})
    widths = dict(outputs)
    field_qualified = unit.get("field", {})
    fields_of = {}
    for field_name in field_qualified:
        fields_of.setdefault(field_name.split(".")[0], []).append(field_name)
    for name, (qualifier, rows) in each.items():
        if name not in widths or qualifier not in widths:
            sys.exit(f"FAIL: gate: {name} or {qualifier} is not a port of {top}")
        elements = widths[qualifier]
        element_width = widths[name] // elements
        if element_width * elements != widths[name] or elements % rows:
            sys.exit(f"FAIL: gate: {name} does not split into the {elements} bits of {qualifier}")
        columns = elements // rows
        add(f"    if ((^{qualifier}) === 1'bx) begin")
        add("      errors = errors + 1;")
        add(f"      if (errors <= 20) $display(\"gate: cycle %0d: {qualifier} unknown\", cycle);")
        add("    end")
        for index in range(elements):
            bit = (rows - 1 - index // columns) * columns + index % columns
            low = (elements - 1 - index) * element_width
            add(f"    if ({qualifier}[{bit}] === 1'b1 && (^{name}[{low + element_width - 1}:{low}]) === 1'bx) begin")
            add("      errors = errors + 1;")
            add(f"      if (errors <= 20) $display(\"gate: cycle %0d: {name} element {index} unknown\", cycle);")
            add("    end")
    for name, width in outputs:
        if name in each:
            continue
        # bits of a field named under "field" are left to its own check
        mask = ["1'b1"] * width
        for field_name in fields_of.get(name, []):
            high, low = ranges[tuple(field_name.split(".", 1))]
            for bit in range(low, high + 1):
                mask[width - 1 - bit] = "1'b0"
        value = name if "1'b0" not in mask else f"({name} & {{{', '.join(mask)}}})"
        condition = f"(^{value}) === 1'bx"
        if name in qualified:
            qualifier = expression(qualified[name], ranges)
            condition = f"({qualifier}) === 1'b1 && " + condition
            add(f"    if ((^({qualifier})) === 1'bx) begin")
            add("      errors = errors + 1;")
            add(f"      if (errors <= 20) $display(\"gate: cycle %0d: {qualified[name]} unknown\", cycle);")
            add("    end")
        add(f"    if ({condition}) begin")
        add("      errors = errors + 1;")
        add(f"      if (errors <= 20) $display(\"gate: cycle %0d: {name} = %h\", cycle, {name});")
        add("    end")
        for field_name in fields_of.get(name, []):
            field_condition = f"({expression(field_qualified[field_name], ranges)}) === 1'b1 && " + \
                              f"(^{expression(field_name, ranges)}) === 1'bx"
            if name in qualified:
                field_condition = f"({expression(qualified[name], ranges)}) === 1'b1 && " + field_condition
            add(f"    if ({field_condition}) begin")
            add("      errors = errors + 1;")
            add(f"      if (errors <= 20) $display(\"gate: cycle %0d: {field_name} unknown\", cycle);")
            add("    end")
    for name, text_expr, value in expected:
        if "." in name:
            high, low = ranges[tuple(name.split(".", 1))]
            width = high - low + 1
        else:
            width = widths[name]
        if value >= 1 << width:
            sys.exit(f"FAIL: gate: expected value of {name} does not fit its {width} bits")
        literal = f"{width}'h{value:x}"
        add(f"    if (idle && {text_expr} !== {literal}) begin")
        add("      errors = errors + 1;")
        add(f"      if (errors <= 20) $display(\"gate: cycle %0d: {name} = %b, expected {value} after reset\", cycle, {text_expr});")
        add("    end")
    add("  endtask")
    add("")
    add("  initial begin")
    add("    repeat (ResetCycles) @(negedge clk_i);")
    add("    rst_ni = 1'b1;")
    add("    for (cycle = 0; cycle < IdleCycles + RandomCycles; cycle = cycle + 1) begin")
    add("      if (cycle >= IdleCycles) begin")
    add("        randomize_inputs();")
    add("        constrain_inputs();")
    add("      end")
    add("      #4;")
    add("      check(cycle >= SettleCycles && cycle < IdleCycles);")
    add("      observe();")
    add("      @(negedge clk_i);")
    add("    end")
    add(f'    $display("gate: {top} {len(outputs)} outputs, {sum(w for _, w in outputs)} bits, '
        f'{len(expected)} reset values, {len(unit.get("when", {})) + len(each)} qualified, %0d idle and %0d random cycles after reset, %0d errors",'
        " IdleCycles, RandomCycles, errors);")
    for index, (name, _) in enumerate(qualifiers):
        add(f'    $display("gate: {top} {name} high in %0d of %0d random cycles", active_{index}, RandomCycles);')
    if stimulus:
        add(f'    $display("gate: {top} input rules {unit["stimulus"]}, %0d random inputs refused", refused);')
    add(f'    if (errors == 0) $display("PASS: gate {top}");')
    add(f'    else $display("FAIL: gate {top}");')
    add("    $finish;")
    add("  end")
    add("endmodule")
    return "\n".join(text) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--sources", required=True, help="file list of the unit, expanded by syn/stk_flist.sh")
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    if args.top not in UNITS:
        sys.exit(f"FAIL: gate: no expected reset values for {args.top} in dv/gate/stk_gate_tb.py")
    unit = UNITS[args.top]
    ports = read_ports(args.netlist, args.top)
    flist = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "syn", "stk_flist.sh")
    expanded = subprocess.run([flist, args.sources], capture_output=True, text=True)
    if expanded.returncode != 0:
        sys.exit(f"FAIL: gate: cannot expand {args.sources}: {expanded.stderr.strip()}")
    listed = expanded.stdout.split()
    sources = ["rtl/common/stk_pkg.sv"] + [name for name in listed
                                         if name.endswith("_pkg.sv") and name != "rtl/common/stk_pkg.sv"]
    named = list(unit.get("reset", {})) + list(unit.get("when", {}).values()) + \
        list(unit.get("field", {})) + list(unit.get("field", {}).values())
    if "stimulus" in unit:
        named += STIMULUS[unit["stimulus"]]["fields"]
    fields = sorted({tuple(name.split(".", 1)) for name in named if "." in name})
    ranges = field_ranges(fields, unit.get("types", {}), sources)
    with open(args.out, "w") as out:
        out.write(write_testbench(args.top, ports, unit, ranges, args.seed))


if __name__ == "__main__":
    main()
