rtl/asd_port_gate.sv
