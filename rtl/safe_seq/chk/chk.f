# safe_seq bound checkers, one file per checker module
