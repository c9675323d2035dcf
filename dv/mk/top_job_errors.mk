# error rows of the architecture that need an identification

$(eval $(call identify_rule,job_errors,1500000))
$(eval $(call identify_rule,pivot,160000))
