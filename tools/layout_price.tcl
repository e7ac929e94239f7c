# kept in the design, so every later repair of the flow pays this price
set_opt_config -area_per_period $::env(PNR_AREA_PER_PERIOD)
