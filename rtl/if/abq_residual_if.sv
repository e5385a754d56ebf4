// In-gate residual phases for the photon-aided correction
interface abq_residual_if;
  import abq_pkg::*;

  logic [LANES-1:0] valid;
  logic signed [LANES-1:0][PHASE_W-1:0] residual;

  modport slot(output valid, output residual);
  modport servo(input valid, input residual);
endinterface
