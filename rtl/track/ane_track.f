rtl/track/ane_track_pkg.sv
rtl/track/ane_chan_update.sv
rtl/track/ane_refresh_loop.sv
