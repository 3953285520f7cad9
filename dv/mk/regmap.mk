# Register map checked against the documents alone

# The zone sets take about 20,000 accesses, so the run needs more than the default watchdog
$(eval $(call toptest,top_regmap,sr,+watchdog=600000))
