rtl/rdo/tpz_rdo_pkg.sv
rtl/rdo/tpz_rdo_transpose.sv
rtl/rdo/tpz_rdo_odd_products.sv
rtl/rdo/tpz_rdo_fwd.sv
rtl/rdo/tpz_rdo_inv.sv
rtl/rdo/tpz_rdo_short_pass.sv
rtl/rdo/tpz_rdo_short.sv
rtl/rdo/tpz_rdo_quant.sv
rtl/rdo/tpz_rdo_dequant.sv
rtl/rdo/tpz_rdo_rate.sv
rtl/rdo/tpz_rdo_recon.sv
rtl/rdo/tpz_rdo_scratch.sv
rtl/rdo/tpz_rdo_pred.sv
rtl/rdo/tpz_rdo_qp.sv
rtl/rdo/tpz_rdo_splice.sv
rtl/rdo/tpz_rdo_pred4.sv
rtl/rdo/tpz_rdo_loop_orig.sv
rtl/rdo/tpz_rdo_loop.sv
rtl/rdo/tpz_rdo_cache.sv
rtl/rdo/tpz_rdo_sched.sv
rtl/rdo/tpz_rdo_results.sv
rtl/rdo/tpz_rdo_lane.sv
rtl/rdo/tpz_rdo.sv
