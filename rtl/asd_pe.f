rtl/asd_pkg.sv
rtl/asd_pe_pkg.sv
rtl/asd_ram_1r1w.sv
rtl/asd_pe_gray_mult.sv
rtl/asd_pe_slicer.sv
rtl/asd_pe_enum.sv
rtl/asd_pe_square.sv
rtl/asd_pe_radius.sv
rtl/asd_pe_psum.sv
rtl/asd_pe_points.sv
rtl/asd_pe_leafset_shared.sv
rtl/asd_pe_leafset_axis.sv
rtl/asd_pe_leafset_sum.sv
rtl/asd_pe_leafset.sv
rtl/asd_pe_leaf_merge.sv
rtl/asd_pe_leaf_metric.sv
rtl/asd_pe_leaf_radius.sv
rtl/asd_pe_leaf.sv
rtl/asd_pe_job_store.sv
rtl/asd_pe_kbest.sv
rtl/asd_pe_nodes.sv
rtl/asd_pe_step.sv
rtl/asd_pe_s1.sv
rtl/asd_pe_s2.sv
rtl/asd_pe_s3.sv
rtl/asd_pe_s4.sv
rtl/asd_pe_context.sv
rtl/asd_pe_result.sv
rtl/asd_pe.sv
