// =============================================================================
// kq_outcome_if.sv : outcome register view for the channels
// =============================================================================

interface kq_outcome_if;
  import kq_pkg::*;

  // every field runs one cycle ahead of the outcome register
  logic [NumResultBits-1:0] value;
  logic [NumResultBits-1:0] valid;
  logic [NumResultBits-1:0] invalid;
  logic [NumResultBits-1:0] pending;
  logic [NumResultBits-1:0] default_value;

  // delivery strobes for the feedback rules
  logic [NumResultBits-1:0] delivered;

  modport meas(
      output value,
      output valid,
      output invalid,
      output pending,
      output default_value,
      output delivered
  );
  modport channel(
      input value,
      input valid,
      input invalid,
      input pending,
      input default_value,
      input delivered
  );
endinterface
