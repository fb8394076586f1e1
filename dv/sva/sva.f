// bound checkers
