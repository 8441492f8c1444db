// Slot reservation between a holder and a taker

interface bn_slot_if;
  logic avail;
  logic take;

  modport giver(output avail, input take);

  modport taker(input avail, output take);
endinterface
