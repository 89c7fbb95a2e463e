-GFFT_POINTS=4096
-GCHANNELS=4
-GSAMPLE_WIDTH=4
-GCODE_CHIPS=1023
-GACC_WIDTH=28
