// Admission and payload path into a bn_ord write half

interface bn_ingress_if #(
    parameter int unsigned DATA_W = 512
);
  import bn_pkg::*;

  localparam int unsigned CNT_W = 8;
  localparam int unsigned BEAT_CNT_W = $clog2(MAX_PAYLOAD_BYTES * 8 / DATA_W + 1);

  // Free space, registered in the write half
  logic [CNT_W-1:0] p_hdr_free;
  logic [CNT_W-1:0] p_beat_free;
  logic [CNT_W-1:0] np_free;
  logic peer_held;

  // Reservations at the first beat
  logic p_admit;
  logic [BEAT_CNT_W-1:0] p_admit_beats;
  logic np_admit;

  // Payload beats of admitted posted TLPs, from the landing register
  logic beat_valid;
  logic [DATA_W-1:0] beat_data;
  logic beat_sop;
  logic beat_eop;

  modport rx(
      input p_hdr_free,
      input p_beat_free,
      input np_free,
      input peer_held,
      output p_admit,
      output p_admit_beats,
      output np_admit,
      output beat_valid,
      output beat_data,
      output beat_sop,
      output beat_eop
  );

  modport ord(
      output p_hdr_free,
      output p_beat_free,
      output np_free,
      output peer_held,
      input p_admit,
      input p_admit_beats,
      input np_admit,
      input beat_valid,
      input beat_data,
      input beat_sop,
      input beat_eop
  );
endinterface
