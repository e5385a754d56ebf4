../../rtl/acq/abq_acq_corr.sv
../../rtl/acq/abq_acq_scan.sv
tb_abq_acq_scan.sv
