-GFFT_POINTS=1024
-GCHANNELS=32
-GSAMPLE_WIDTH=4
-GCODE_CHIPS=1023
-GACC_WIDTH=28
