prep -top sfh_spc_decide
flatten
chformal -lower
sat -prove-asserts -verify
