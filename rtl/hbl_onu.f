// the PHY, then the framing sublayer
-F hbl_onu_phy.f
-F hbl_xgtc.f

// top
hbl_onu.sv
