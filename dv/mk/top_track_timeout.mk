# tracking trial and rollback applied by the strobe timeout on a chain whose slot strobes stop

$(eval $(call track_rule,track_timeout,600000))
