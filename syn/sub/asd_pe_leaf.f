rtl/asd_pkg.sv
rtl/asd_pe_pkg.sv
rtl/asd_pe_leafset_shared.sv
rtl/asd_pe_leafset_axis.sv
rtl/asd_pe_leafset_sum.sv
rtl/asd_pe_leafset.sv
rtl/asd_pe_leaf_merge.sv
rtl/asd_pe_leaf_metric.sv
rtl/asd_pe_leaf_radius.sv
rtl/asd_pe_leaf.sv
