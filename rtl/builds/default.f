-GFFT_POINTS=65536
-GCHANNELS=32
-GSAMPLE_WIDTH=4
-GCODE_CHIPS=10230
-GACC_WIDTH=28
