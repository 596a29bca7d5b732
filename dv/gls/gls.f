rtl/tev_pkg.sv
rtl/common/tev_crc_pkg.sv
dv/gls/tev_top.sv
