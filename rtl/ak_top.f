rtl/common/ak_pkg.sv
rtl/common/ak_ram_sp.sv
rtl/ctl/ak_ctl_pkg.sv
rtl/ctl/ak_ctl_rvc.sv
rtl/ctl/ak_ctl_decode.sv
rtl/ctl/ak_ctl_fetch.sv
rtl/ctl/ak_ctl_regfile.sv
rtl/ctl/ak_ctl_div.sv
rtl/ctl/ak_ctl_tcm.sv
rtl/ctl/ak_ctl_ctx.sv
rtl/ctl/ak_ctl_issue.sv
rtl/ctl/ak_ctl_ex.sv
rtl/ctl/ak_ctl_exec.sv
rtl/ctl/ak_ctl_mem.sv
rtl/ctl/ak_ctl_leave.sv
rtl/ctl/ak_ctl_stages.sv
rtl/ctl/ak_ctl.sv
rtl/sched/ak_sched_pkg.sv
rtl/sched/ak_sched_group.sv
rtl/sched/ak_sched_abort.sv
rtl/sched/ak_sched_cpl.sv
rtl/sched/ak_sched_timer.sv
rtl/sched/ak_sched_pick.sv
rtl/sched/ak_sched_ctx.sv
rtl/sched/ak_sched.sv
rtl/cfg/ak_cfg_pkg.sv
rtl/cfg/ak_cfg_regs.sv
rtl/cfg/ak_cfg.sv
rtl/mem/ak_mem_pkg.sv
rtl/mem/ak_mem_agen.sv
rtl/mem/ak_mem_bank.sv
rtl/mem/ak_mem_own_bank.sv
rtl/mem/ak_mem_own.sv
rtl/mem/ak_mem_scalar.sv
rtl/mem/ak_mem_xbar.sv
rtl/mem/ak_mem.sv
rtl/cmac/ak_cmac_pkg.sv
rtl/cmac/ak_cmac_twiddle.sv
rtl/common/ak_job_queue.sv
rtl/cmac/ak_cmac_acc.sv
rtl/cmac/ak_cmac_result.sv
rtl/cmac/ak_cmac_mul.sv
rtl/cmac/ak_cmac_dp.sv
rtl/cmac/ak_cmac_check.sv
rtl/cmac/ak_cmac_strm.sv
rtl/cmac/ak_cmac_ctl.sv
rtl/cmac/ak_cmac.sv
rtl/calu/ak_calu_pkg.sv
rtl/calu/ak_calu_sine.sv
rtl/calu/ak_calu_nco.sv
rtl/calu/ak_calu_cordic.sv
rtl/calu/ak_calu_demap.sv
rtl/calu/ak_calu_dp.sv
rtl/calu/ak_calu_ctl.sv
rtl/calu/ak_calu.sv
rtl/dfe/ak_dfe_pkg.sv
rtl/dfe/ak_dfe_det.sv
rtl/dfe/ak_dfe_chan.sv
rtl/dfe/ak_dfe.sv
rtl/bit/ak_bit_pkg.sv
rtl/bit/ak_bit_deint_pkg.sv
rtl/bit/ak_bit_ctl.sv
rtl/bit/ak_bit_oq.sv
rtl/bit/ak_bit_lfsr.sv
rtl/bit/ak_bit_word.sv
rtl/bit/ak_bit_deint_wr.sv
rtl/bit/ak_bit_deint_rd.sv
rtl/bit/ak_bit_deint_buf.sv
rtl/bit/ak_bit_deint.sv
rtl/bit/ak_bit.sv
rtl/vit/ak_vit_pkg.sv
rtl/vit/ak_vit_bm.sv
rtl/vit/ak_vit_acs.sv
rtl/vit/ak_vit_best.sv
rtl/vit/ak_vit_trace.sv
rtl/vit/ak_vit_check.sv
rtl/vit/ak_vit_spread.sv
rtl/vit/ak_vit_ctl.sv
rtl/vit/ak_vit.sv
rtl/dma/ak_dma_pkg.sv
rtl/dma/ak_dma_ctx.sv
rtl/dma/ak_dma_arb.sv
rtl/dma/ak_dma_rd.sv
rtl/dma/ak_dma_wr.sv
rtl/dma/ak_dma.sv
rtl/top/ak_top.sv
