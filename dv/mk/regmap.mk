# Register map checked against the documents alone

$(eval $(call toptest,top_regmap,sr,))
