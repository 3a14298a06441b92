# spec_hist bound checkers
