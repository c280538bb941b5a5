# Completer local timeout while VC 1 credit is withheld, on the bridge build

.PHONY: test_cpl_credit

test_cpl_credit:
	$(call tb_run,tb_cpl_credit,bridge,test_cpl_credit)

TB_TESTS += test_cpl_credit
