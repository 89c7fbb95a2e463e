-GFFT_POINTS=16384
-GCHANNELS=8
-GSAMPLE_WIDTH=4
-GCODE_CHIPS=1023
-GACC_WIDTH=32
