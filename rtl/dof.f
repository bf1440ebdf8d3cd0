rtl/dof_pkg.sv
-f rtl/common.f
rtl/dof_axi_split.sv
rtl/dof_axi_write.sv
rtl/dof_axi_read.sv
rtl/dof_axi.sv
rtl/dof_csr.sv
rtl/dof_grad_pkg.sv
rtl/dof_grad_stream.sv
rtl/dof_grad_fetch.sv
rtl/dof_grad_column.sv
rtl/dof_grad_running.sv
rtl/dof_grad_conf.sv
rtl/dof_grad.sv
rtl/dof_solve_divider.sv
rtl/dof_solve_gside.sv
rtl/dof_solve_bside.sv
rtl/dof_solve.sv
rtl/dof_band_pkg.sv
rtl/dof_band_fill.sv
rtl/dof_band_written.sv
rtl/dof_band_entries.sv
rtl/dof_band_store.sv
rtl/dof_band_prior.sv
rtl/dof_band.sv
rtl/dof_warp_bilinear.sv
rtl/dof_warp_tree.sv
rtl/dof_warp.sv
rtl/dof_ingest_source.sv
rtl/dof_ingest.sv
rtl/dof_pyr_filter.sv
rtl/dof_pyr_writer.sv
rtl/dof_pyr.sv
rtl/dof_sched_ready.sv
rtl/dof_sched_group.sv
rtl/dof_sched_issue.sv
rtl/dof_sched_prior.sv
rtl/dof_sched_coarse.sv
rtl/dof_sched_release.sv
rtl/dof_sched_rate.sv
rtl/dof_sched_frame.sv
rtl/dof_sched.sv
rtl/dof_post_stats.sv
rtl/dof_post_rank.sv
rtl/dof_post_median.sv
rtl/dof_post_prior.sv
rtl/dof_post.sv
rtl/dof_top.sv
