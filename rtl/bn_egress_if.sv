// Egress credits and sent counts between bn_ord's read half and bn_tx

interface bn_egress_if;
  import bn_pkg::*;

  // Remaining transmit credits, saturated, all ones when infinite. Reads carry no data, so
  // there is no NPD count.
  logic [CRED_HDR_W-1:0] ph_avail;
  logic [CRED_DATA_W-1:0] pd_avail;
  logic [CRED_HDR_W-1:0] nph_avail;
  logic [CRED_HDR_W-1:0] cplh_avail;
  logic [CRED_DATA_W-1:0] cpld_avail;

  // Credits spent by a TLP whose first beat the controller took
  logic take;
  bn_class_e take_class;
  logic [CRED_DATA_W-1:0] take_data;

  // A forwarded or internal posted TLP has left completely
  logic p_sent;

  // An internal read was dropped before it reached the register file
  logic np_int_drop;

  modport ord(
      output ph_avail,
      output pd_avail,
      output nph_avail,
      output cplh_avail,
      output cpld_avail,
      input take,
      input take_class,
      input take_data,
      input p_sent,
      input np_int_drop
  );

  modport tx(
      input ph_avail,
      input pd_avail,
      input nph_avail,
      input cplh_avail,
      input cpld_avail,
      output take,
      output take_class,
      output take_data,
      output p_sent,
      output np_int_drop
  );
endinterface
