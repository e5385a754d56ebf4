// Epoch bundles, servo to slot map
interface abq_epoch_if;
  import abq_pkg::*;

  logic publish;
  logic restart;
  epoch_bundle_t bundle;

  modport servo(output publish, output restart, output bundle);
  modport slot(input publish, input restart, input bundle);
  modport monitor(input publish, input restart, input bundle);
endinterface
