-GFFT_POINTS=1024
-GCHANNELS=4
-GSAMPLE_WIDTH=4
-GCODE_CHIPS=10230
-GACC_WIDTH=28
