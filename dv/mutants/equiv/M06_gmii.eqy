# M06 with GMII lanes (LANE_W 8). txc_lane_q is one bit wide, so +1 and -1 give the same lane.

[gold]
read_verilog -Irtl/include rtl/mac/icn_mac_tx_codec.v
chparam -set LANE_W 8 -set PTR_W 4 icn_mac_tx_codec
prep -top icn_mac_tx_codec

[gate]
read_verilog -Irtl/include gate.v
chparam -set LANE_W 8 -set PTR_W 4 icn_mac_tx_codec
prep -top icn_mac_tx_codec

# We use sby because the sat strategy passed a non-equivalent change to this register, which
# has an asynchronous reset, when we tried it.
[strategy sby]
use sby
engine smtbmc
depth 5
