# The IDFT holds twenty 2048 x 39 bank macros of 166.6 um height, which a
# square core sized by utilization would not fit side by side.
export DIE_AREA  = 0 0 500 500
export CORE_AREA = 5 5 495 495
