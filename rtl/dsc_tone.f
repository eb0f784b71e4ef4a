dsc_cmul.v
dsc_tone_pair.v
dsc_tone_tree.v
dsc_tone_window.v
dsc_tone_centroid.v
dsc_tone.v
