dv/cover/cover.vlt
dv/cover/hgm_unit_cover.sv
