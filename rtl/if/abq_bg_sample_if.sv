// Out-of-gate codes for background recalibration
interface abq_bg_sample_if;
  import abq_pkg::*;

  logic [LANES-1:0] valid;
  input_id_t [LANES-1:0] input_id;
  logic [LANES-1:0][CODE_W-1:0] code;

  modport slot(output valid, output input_id, output code);
  modport cal(input valid, input input_id, input code);
endinterface
