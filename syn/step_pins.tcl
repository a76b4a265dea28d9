# Pin sides of bth_gmd_body_step

# Put the inputs on the left edge and the outputs on the right edge, so that in bth_gmd_body
# the first step feeds the second straight across the channel between them
set_io_pin_constraint -direction INPUT -region left:*
set_io_pin_constraint -direction OUTPUT -region right:*
