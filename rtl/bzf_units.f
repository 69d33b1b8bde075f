${BZF_ROOT}/rtl/pkg/bzf_pkg.sv
${BZF_ROOT}/rtl/array/bzf_array_pkg.sv
${BZF_ROOT}/rtl/common/bzf_ram_macro.sv
${BZF_ROOT}/rtl/common/bzf_ram_1p.sv
${BZF_ROOT}/rtl/common/bzf_fifo.sv
${BZF_ROOT}/rtl/common/bzf_rr_arb.sv
${BZF_ROOT}/rtl/common/bzf_rr_gnt.sv
${BZF_ROOT}/rtl/regs/bzf_regs_car.sv
${BZF_ROOT}/rtl/regs/bzf_regs.sv
${BZF_ROOT}/rtl/sched/bzf_sched_admit.sv
${BZF_ROOT}/rtl/sched/bzf_sched_jobs.sv
${BZF_ROOT}/rtl/sched/bzf_sched_select.sv
${BZF_ROOT}/rtl/sched/bzf_sched_fill.sv
${BZF_ROOT}/rtl/sched/bzf_sched_issue.sv
${BZF_ROOT}/rtl/sched/bzf_sched_rec.sv
${BZF_ROOT}/rtl/sched/bzf_sched_return.sv
${BZF_ROOT}/rtl/sched/bzf_sched_ctx.sv
${BZF_ROOT}/rtl/sched/bzf_sched.sv
${BZF_ROOT}/rtl/fetch/bzf_fetch_pkg.sv
${BZF_ROOT}/rtl/fetch/bzf_fetch_issue.sv
${BZF_ROOT}/rtl/fetch/bzf_fetch.sv
${BZF_ROOT}/rtl/scratch/bzf_scratch.sv
${BZF_ROOT}/rtl/array/bzf_array_acc.sv
${BZF_ROOT}/rtl/array/bzf_array_csa.sv
${BZF_ROOT}/rtl/array/bzf_array_lane.sv
${BZF_ROOT}/rtl/array/bzf_array_tree.sv
${BZF_ROOT}/rtl/array/bzf_array_arb.sv
${BZF_ROOT}/rtl/array/bzf_array.sv
${BZF_ROOT}/rtl/recip/bzf_recip_table.sv
${BZF_ROOT}/rtl/recip/bzf_recip.sv
${BZF_ROOT}/rtl/gram/bzf_gram_pkg.sv
${BZF_ROOT}/rtl/gram/bzf_gram_sigma.sv
${BZF_ROOT}/rtl/gram/bzf_gram_issue.sv
${BZF_ROOT}/rtl/gram/bzf_gram_scale.sv
${BZF_ROOT}/rtl/gram/bzf_gram_norm.sv
${BZF_ROOT}/rtl/gram/bzf_gram.sv
${BZF_ROOT}/rtl/dom/bzf_dom_pkg.sv
${BZF_ROOT}/rtl/dom/bzf_dom_eval.sv
${BZF_ROOT}/rtl/dom/bzf_dom.sv
${BZF_ROOT}/rtl/neu/bzf_neu_pkg.sv
${BZF_ROOT}/rtl/neu/bzf_neu_mul.sv
${BZF_ROOT}/rtl/neu/bzf_neu_vform.sv
${BZF_ROOT}/rtl/neu/bzf_neu_limit.sv
${BZF_ROOT}/rtl/neu/bzf_neu_exp.sv
${BZF_ROOT}/rtl/neu/bzf_neu_sweep.sv
${BZF_ROOT}/rtl/neu/bzf_neu.sv
${BZF_ROOT}/rtl/chol/bzf_chol_pkg.sv
${BZF_ROOT}/rtl/chol/bzf_chol_csa.sv
${BZF_ROOT}/rtl/chol/bzf_chol_mul_cs.sv
${BZF_ROOT}/rtl/chol/bzf_chol_mul.sv
${BZF_ROOT}/rtl/chol/bzf_chol_mac.sv
${BZF_ROOT}/rtl/chol/bzf_chol_store.sv
${BZF_ROOT}/rtl/chol/bzf_chol_wb.sv
${BZF_ROOT}/rtl/chol/bzf_chol_scale.sv
${BZF_ROOT}/rtl/chol/bzf_chol_pivot.sv
${BZF_ROOT}/rtl/chol/bzf_chol_recips.sv
${BZF_ROOT}/rtl/chol/bzf_chol_out.sv
${BZF_ROOT}/rtl/chol/bzf_chol_slot.sv
${BZF_ROOT}/rtl/chol/bzf_chol_arb.sv
${BZF_ROOT}/rtl/chol/bzf_chol.sv
${BZF_ROOT}/rtl/prod/bzf_prod_pkg.sv
${BZF_ROOT}/rtl/prod/bzf_prod_mul.sv
${BZF_ROOT}/rtl/prod/bzf_prod_feed.sv
${BZF_ROOT}/rtl/prod/bzf_prod_col.sv
${BZF_ROOT}/rtl/prod/bzf_prod_pow.sv
${BZF_ROOT}/rtl/prod/bzf_prod_scale.sv
${BZF_ROOT}/rtl/prod/bzf_prod.sv
${BZF_ROOT}/rtl/wr/bzf_wr_buf.sv
${BZF_ROOT}/rtl/wr/bzf_wr_commit.sv
${BZF_ROOT}/rtl/wr/bzf_wr_issue.sv
${BZF_ROOT}/rtl/wr/bzf_wr_wchan.sv
${BZF_ROOT}/rtl/wr/bzf_wr_track.sv
${BZF_ROOT}/rtl/wr/bzf_wr.sv
${BZF_ROOT}/rtl/top/bzf_top.sv
