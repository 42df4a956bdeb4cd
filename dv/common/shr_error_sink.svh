// Receiver of the failures that the shared drivers find.
virtual class shr_error_sink;
  pure virtual function void error(string text);
endclass
