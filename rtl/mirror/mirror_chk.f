// Mirror checkers
