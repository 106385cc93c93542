rtl/asd_pkg.sv
dv/unit/model/tb_model.sv
