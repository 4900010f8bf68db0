-f dv/unit/mitigation/files.f
dv/unit/mitigation_cascade/tb_mitigation_cascade.sv
