# The IDFT inside the pass holds twenty 2048 x 39 bank macros of 166.6 um
# height, as in kt_idft_flat, and the scratch reader adds its read buffer, so
# the core is a little larger than the IDFT's own.
export DIE_AREA  = 0 0 540 540
export CORE_AREA = 5 5 535 535
